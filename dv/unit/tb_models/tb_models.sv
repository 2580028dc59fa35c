// Model testbench

module tb;
  timeunit 1ns; timeprecision 1ps;
  import can_bus_pkg::*;
  import eth_types_pkg::*;
  import eth_link_pkg::*;
  import pcap_pkg::*;
  import host_types_pkg::*;
  import host_bfm_pkg::*;

  localparam int NUM_CAN = 2;
  localparam int NUM_PORTS = 2;
  localparam int WATCHDOG_CYCLES = 40_000_000;
  localparam real CLOCK_NS = 3.0;

  // Longest wait of an express frame behind a preemptable one, in bytes
  // It adds the header, a 60-byte fragment, 59 bytes that cannot be cut off, the FCS and the gap.
  localparam int EXPRESS_WAIT_BYTES = 8 + 60 + 59 + 4 + 12;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  logic [31:0] time_ns = '0;
  int    errors = 0;
  int    checks = 0;
  int    cycles = 0;
  string test_name;
  string outdir;
  int unsigned seed;

  always #1.5 clk = ~clk;

  // Stand-in time base
  always @(posedge clk) time_ns <= (rst_n === 1'b1) ? time_ns + 32'd3 : 32'd0;

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d cycles without an end of test", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // CAN handover wires
  logic [NUM_CAN-1:0]       can_rx_valid;
  logic [NUM_CAN-1:0]       can_rx_ready;
  logic [NUM_CAN-1:0]       can_rx_first;
  logic [NUM_CAN-1:0]       can_rx_last;
  logic [NUM_CAN-1:0][31:0] can_rx_data;
  logic [NUM_CAN-1:0][28:0] can_rx_id;
  logic [NUM_CAN-1:0]       can_rx_ide;
  logic [NUM_CAN-1:0]       can_rx_fdf;
  logic [NUM_CAN-1:0]       can_rx_brs;
  logic [NUM_CAN-1:0]       can_rx_esi;
  logic [NUM_CAN-1:0][3:0]  can_rx_dlc;
  logic [NUM_CAN-1:0][31:0] can_rx_timestamp;
  logic [NUM_CAN-1:0]       can_tx_valid;
  logic [NUM_CAN-1:0]       can_tx_ready;
  logic [NUM_CAN-1:0]       can_tx_first;
  logic [NUM_CAN-1:0]       can_tx_last;
  logic [NUM_CAN-1:0][31:0] can_tx_data;
  logic [NUM_CAN-1:0][28:0] can_tx_id;
  logic [NUM_CAN-1:0]       can_tx_ide;
  logic [NUM_CAN-1:0]       can_tx_fdf;
  logic [NUM_CAN-1:0]       can_tx_brs;
  logic [NUM_CAN-1:0]       can_tx_esi;
  logic [NUM_CAN-1:0][3:0]  can_tx_dlc;
  logic [NUM_CAN-1:0][3:0]  can_tx_tag;
  logic [NUM_CAN-1:0]       can_tx_status_valid;
  logic [NUM_CAN-1:0][3:0]  can_tx_status_tag;
  logic [NUM_CAN-1:0]       can_tx_status_done;
  logic [NUM_CAN-1:0]       can_tx_abort_request;

  // Ethernet wires
  logic [NUM_PORTS-1:0][31:0] eth_tx_express_tdata;
  logic [NUM_PORTS-1:0][3:0]  eth_tx_express_tkeep;
  logic [NUM_PORTS-1:0]       eth_tx_express_tlast;
  logic [NUM_PORTS-1:0]       eth_tx_express_tvalid;
  logic [NUM_PORTS-1:0]       eth_tx_express_tready;
  logic [NUM_PORTS-1:0][31:0] eth_tx_preempt_tdata;
  logic [NUM_PORTS-1:0][3:0]  eth_tx_preempt_tkeep;
  logic [NUM_PORTS-1:0]       eth_tx_preempt_tlast;
  logic [NUM_PORTS-1:0]       eth_tx_preempt_tvalid;
  logic [NUM_PORTS-1:0]       eth_tx_preempt_tready;
  logic [NUM_PORTS-1:0][31:0] eth_rx_express_tdata;
  logic [NUM_PORTS-1:0][3:0]  eth_rx_express_tkeep;
  logic [NUM_PORTS-1:0]       eth_rx_express_tlast;
  logic [NUM_PORTS-1:0]       eth_rx_express_tuser;
  logic [NUM_PORTS-1:0]       eth_rx_express_tvalid;
  logic [NUM_PORTS-1:0]       eth_rx_express_tready;
  logic [NUM_PORTS-1:0][31:0] eth_rx_preempt_tdata;
  logic [NUM_PORTS-1:0][3:0]  eth_rx_preempt_tkeep;
  logic [NUM_PORTS-1:0]       eth_rx_preempt_tlast;
  logic [NUM_PORTS-1:0]       eth_rx_preempt_tuser;
  logic [NUM_PORTS-1:0]       eth_rx_preempt_tvalid;
  logic [NUM_PORTS-1:0]       eth_rx_preempt_tready;
  logic [NUM_PORTS-1:0]       eth_hold_request;

  // Host wires
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic [31:0] host_in_tdata;
  logic [3:0]  host_in_tkeep;
  logic        host_in_tlast;
  logic        host_in_tvalid;
  logic        host_in_tready;
  logic [31:0] host_out_tdata;
  logic [3:0]  host_out_tkeep;
  logic        host_out_tlast;
  logic        host_out_tvalid;
  logic        host_out_tready;

  can_bus_harness #(
      .NUM_CAN(NUM_CAN)
  ) u_can (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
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
      .can_rx_timestamp(can_rx_timestamp),
      .can_tx_valid(can_tx_valid),
      .can_tx_ready(can_tx_ready),
      .can_tx_first(can_tx_first),
      .can_tx_last(can_tx_last),
      .can_tx_data(can_tx_data),
      .can_tx_id(can_tx_id),
      .can_tx_ide(can_tx_ide),
      .can_tx_fdf(can_tx_fdf),
      .can_tx_brs(can_tx_brs),
      .can_tx_esi(can_tx_esi),
      .can_tx_dlc(can_tx_dlc),
      .can_tx_tag(can_tx_tag),
      .can_tx_status_valid(can_tx_status_valid),
      .can_tx_status_tag(can_tx_status_tag),
      .can_tx_status_done(can_tx_status_done),
      .can_tx_abort_request(can_tx_abort_request)
  );

  loop_can_block #(
      .NUM_CAN(NUM_CAN)
  ) u_can_block (
      .clk(clk),
      .rst_n(rst_n),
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
      .can_rx_timestamp(can_rx_timestamp),
      .can_tx_valid(can_tx_valid),
      .can_tx_ready(can_tx_ready),
      .can_tx_first(can_tx_first),
      .can_tx_last(can_tx_last),
      .can_tx_data(can_tx_data),
      .can_tx_id(can_tx_id),
      .can_tx_ide(can_tx_ide),
      .can_tx_fdf(can_tx_fdf),
      .can_tx_brs(can_tx_brs),
      .can_tx_esi(can_tx_esi),
      .can_tx_dlc(can_tx_dlc),
      .can_tx_tag(can_tx_tag),
      .can_tx_status_valid(can_tx_status_valid),
      .can_tx_status_tag(can_tx_status_tag),
      .can_tx_status_done(can_tx_status_done),
      .can_tx_abort_request(can_tx_abort_request)
  );

  eth_harness #(
      .NUM_PORTS(NUM_PORTS)
  ) u_eth (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .eth_tx_express_tdata(eth_tx_express_tdata),
      .eth_tx_express_tkeep(eth_tx_express_tkeep),
      .eth_tx_express_tlast(eth_tx_express_tlast),
      .eth_tx_express_tvalid(eth_tx_express_tvalid),
      .eth_tx_express_tready(eth_tx_express_tready),
      .eth_tx_preempt_tdata(eth_tx_preempt_tdata),
      .eth_tx_preempt_tkeep(eth_tx_preempt_tkeep),
      .eth_tx_preempt_tlast(eth_tx_preempt_tlast),
      .eth_tx_preempt_tvalid(eth_tx_preempt_tvalid),
      .eth_tx_preempt_tready(eth_tx_preempt_tready),
      .eth_rx_express_tdata(eth_rx_express_tdata),
      .eth_rx_express_tkeep(eth_rx_express_tkeep),
      .eth_rx_express_tlast(eth_rx_express_tlast),
      .eth_rx_express_tuser(eth_rx_express_tuser),
      .eth_rx_express_tvalid(eth_rx_express_tvalid),
      .eth_rx_express_tready(eth_rx_express_tready),
      .eth_rx_preempt_tdata(eth_rx_preempt_tdata),
      .eth_rx_preempt_tkeep(eth_rx_preempt_tkeep),
      .eth_rx_preempt_tlast(eth_rx_preempt_tlast),
      .eth_rx_preempt_tuser(eth_rx_preempt_tuser),
      .eth_rx_preempt_tvalid(eth_rx_preempt_tvalid),
      .eth_rx_preempt_tready(eth_rx_preempt_tready),
      .eth_hold_request(eth_hold_request)
  );

  loop_eth_block #(
      .NUM_PORTS(NUM_PORTS)
  ) u_eth_block (
      .clk(clk),
      .rst_n(rst_n),
      .eth_tx_express_tdata(eth_tx_express_tdata),
      .eth_tx_express_tkeep(eth_tx_express_tkeep),
      .eth_tx_express_tlast(eth_tx_express_tlast),
      .eth_tx_express_tvalid(eth_tx_express_tvalid),
      .eth_tx_express_tready(eth_tx_express_tready),
      .eth_tx_preempt_tdata(eth_tx_preempt_tdata),
      .eth_tx_preempt_tkeep(eth_tx_preempt_tkeep),
      .eth_tx_preempt_tlast(eth_tx_preempt_tlast),
      .eth_tx_preempt_tvalid(eth_tx_preempt_tvalid),
      .eth_tx_preempt_tready(eth_tx_preempt_tready),
      .eth_rx_express_tdata(eth_rx_express_tdata),
      .eth_rx_express_tkeep(eth_rx_express_tkeep),
      .eth_rx_express_tlast(eth_rx_express_tlast),
      .eth_rx_express_tuser(eth_rx_express_tuser),
      .eth_rx_express_tvalid(eth_rx_express_tvalid),
      .eth_rx_express_tready(eth_rx_express_tready),
      .eth_rx_preempt_tdata(eth_rx_preempt_tdata),
      .eth_rx_preempt_tkeep(eth_rx_preempt_tkeep),
      .eth_rx_preempt_tlast(eth_rx_preempt_tlast),
      .eth_rx_preempt_tuser(eth_rx_preempt_tuser),
      .eth_rx_preempt_tvalid(eth_rx_preempt_tvalid),
      .eth_rx_preempt_tready(eth_rx_preempt_tready),
      .eth_hold_request(eth_hold_request)
  );

  host_harness u_host (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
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

  loop_host_block u_host_block (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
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

  // Hold request edges seen at the pins
  real hold_rise_ns[NUM_PORTS][$];
  real hold_fall_ns[NUM_PORTS][$];
  logic [NUM_PORTS-1:0] hold_seen = '0;

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (eth_hold_request[p] === 1'b1 && !hold_seen[p]) hold_rise_ns[p].push_back($realtime);
      if (eth_hold_request[p] !== 1'b1 && hold_seen[p]) hold_fall_ns[p].push_back($realtime);
      hold_seen[p] <= (eth_hold_request[p] === 1'b1);
    end
  end

  // Checks

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR %s: %s", test_name, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic bit near(real value, real expected, real tolerance);
    return value >= expected - tolerance && value <= expected + tolerance;
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int length);
    @(posedge clk);
    rst_n <= 1'b0;
    clocks(length);
    rst_n <= 1'b1;
  endtask

  function automatic can_frame make_can(bit [28:0] id, bit ide, bit fdf, bit brs, int dlc, bit [3:0] tag);
    can_frame frame = new();
    frame.id = id;
    frame.ide = ide;
    frame.fdf = fdf;
    frame.brs = brs;
    frame.dlc = 4'(dlc);
    frame.tag = tag;
    for (int i = 0; i < frame.length(); i++) frame.data.push_back(byte'($urandom));
    return frame;
  endfunction

  function automatic eth_frame make_eth(int length, byte unsigned label);
    eth_frame frame = new();
    for (int i = 0; i < length; i++) frame.data.push_back(byte'($urandom));
    frame.data[0] = 8'h02;
    frame.data[11] = label;
    return frame;
  endfunction

  function automatic bit same_bytes(byte unsigned a[$], byte unsigned b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void padded(ref byte unsigned data[$]);
    while (data.size() < 60) data.push_back(8'h00);
  endfunction

  // Let each receive lane of a port see its first frame end, which the block drops after reset
  task automatic sync_receive(int port);
    byte unsigned filler[$];
    repeat (60) filler.push_back(8'hEE);
    void'(u_eth.port[port].drive_bytes(filler, 1'b1, 1'b0));
    void'(u_eth.port[port].drive_bytes(filler, 1'b0, 1'b0));
    while (u_eth_block.rx_discarded[port][0] == 0 || u_eth_block.rx_discarded[port][1] == 0) clocks(10);
  endtask

  // CAN tests

  task automatic test_can_arbitration();
    can_bus bus = u_can.bus[0];
    can_node nodes[4];
    bit [28:0] expected_ids[4] = '{29'h100, 29'h200, (29'h200 << 18) | 29'h155, 29'h300};
    bit expected_ide[4] = '{1'b0, 1'b0, 1'b1, 1'b0};
    // Worst-case bit counts from SOF to the end of EOF, without the intermission
    // An FD base frame of 64 bytes with BRS takes 31 nominal and 678 data bits. Classic frames take
    // 52 bits (base, 0 bytes), 97 bits (extended, 2 bytes) and 132 bits (base, 8 bytes).
    real expected_ns[4] = '{31 * 2000.0 + 678 * 500.0, 52 * 2000.0, 97 * 2000.0, 132 * 2000.0};

    $display("can_arbitration: four nodes queue at once at 500 kbit/s and 2 Mbit/s");
    bus.set_rates(500.0e3, 2.0e6);
    nodes[0] = bus.add_periodic(29'h300, 1'b0, 1'b0, 1'b0, 8, 1.0e9, 0.0);
    nodes[1] = bus.add_periodic(29'h100, 1'b0, 1'b1, 1'b1, 15, 1.0e9, 0.0);
    nodes[2] = bus.add_periodic((29'h200 << 18) | 29'h155, 1'b1, 1'b0, 1'b0, 2, 1.0e9, 0.0);
    nodes[3] = bus.add_periodic(29'h200, 1'b0, 1'b0, 1'b0, 0, 1.0e9, 0.0);
    foreach (nodes[i]) nodes[i].start_ns = 10000.0;
    bus.start();

    while (u_can_block.rx_frames[0].size() < 4 && $realtime < 2.0e6) #1000;
    check(bus.log.size() == 4, $sformatf("%0d frames on the bus, expected 4", bus.log.size()));
    check(u_can_block.rx_frames[0].size() == 4, $sformatf("%0d frames handed over, expected 4",
                                                           u_can_block.rx_frames[0].size()));
    for (int i = 0; i < 4 && i < bus.log.size(); i++) begin
      can_frame frame = bus.log[i];
      real on_bus = frame.eof_ns - frame.sof_ns;
      $display("can_arbitration: frame %0d id 0x%0h ide %0d sof %0.0f ns eof %0.0f ns", i, frame.id, frame.ide,
               frame.sof_ns, frame.eof_ns);

      // Check the order, the length and the timing
      check(frame.id == expected_ids[i] && frame.ide == expected_ide[i],
            $sformatf("frame %0d has id 0x%0h ide %0d, expected 0x%0h ide %0d", i, frame.id, frame.ide,
                      expected_ids[i], expected_ide[i]));
      check(near(on_bus, expected_ns[i], 0.01), $sformatf("frame %0d took %0.1f ns, expected %0.1f", i, on_bus,
                                                          expected_ns[i]));
      if (i > 0) begin
        check(near(frame.sof_ns, bus.log[i-1].eof_ns + 3 * 2000.0, 0.01),
              $sformatf("frame %0d starts %0.1f ns after the previous EOF, expected the 6000 ns intermission", i,
                        frame.sof_ns - bus.log[i-1].eof_ns));
      end
      check(near(real'(frame.timestamp), frame.sof_ns - bus.log[0].sof_ns + real'(bus.log[0].timestamp), 6.0),
            $sformatf("frame %0d timestamp %0d does not follow its SOF", i, frame.timestamp));

      // Check the handover
      if (i < u_can_block.rx_frames[0].size()) begin
        can_frame handed = u_can_block.rx_frames[0][i];
        check(handed.same_content(frame) && handed.timestamp == frame.timestamp,
              $sformatf("frame %0d handed over as %s ts %0d, sent as %s ts %0d", i, handed.describe(),
                        handed.timestamp, frame.describe(), frame.timestamp));
        check(handed.header_taken_ns >= frame.eof_ns, $sformatf("frame %0d handed over before its EOF", i));
      end
    end

    // Check the handover times
    foreach (bus.controller.handed[i]) begin
      check(bus.controller.handed[i].handover_ns >= bus.controller.handed[i].header_taken_ns
            && bus.controller.handed[i].handover_ns > 0.0, $sformatf("handover %0d has no handover time", i));
    end
  endtask

  task automatic test_can_babbler();
    can_bus bus = u_can.bus[1];
    can_node babbler;
    can_node victim;
    real load;

    $display("can_babbler: one ID back to back against a lower-priority periodic node");
    babbler = bus.add_babbler(29'h010, 1'b0, 1'b1, 15);
    victim = bus.add_periodic(29'h400, 1'b0, 1'b0, 1'b0, 8, 1.0e6, 0.0);
    bus.start();
    #1.0e6;
    bus.start_measure();
    #10.0e6;
    load = bus.load_percent();

    $display("can_babbler: bus load %0.3f %% over 10 ms, babbler %0d frames, periodic node %0d sent, %0d waiting",
             load, babbler.frames_sent, victim.frames_sent, victim.pending.size());
    check(load >= 99.99 && load <= 100.001, $sformatf("babbler bus load %0.3f %%, expected 100 %%", load));
    check(victim.frames_sent == 0, "the lower-priority node got a frame through a babbler");
    check(victim.pending.size() >= 10, "the lower-priority node did not queue its frames");
    check(babbler.frames_sent >= 26, $sformatf("babbler sent %0d frames in 11 ms", babbler.frames_sent));
    check(u_can_block.rx_frames[1].size() >= babbler.frames_sent - 1,
          $sformatf("%0d babbler frames handed over of %0d", u_can_block.rx_frames[1].size(), babbler.frames_sent));
    foreach (u_can_block.rx_frames[1][i]) begin
      check(u_can_block.rx_frames[1][i].id == 29'h010, "a frame other than the babbler's was handed over");
    end
  endtask

  task automatic test_can_load();
    can_bus periodic_bus = u_can.bus[0];
    can_bus random_bus = u_can.bus[1];
    real periodic_load;
    real random_load;

    $display("can_load: periodic ECUs at 80 %% on channel 0, random ECUs at 50 %% on channel 1");
    periodic_bus.add_periodic_load(80.0, 29'h100, 16, 1'b0, 50);
    random_bus.add_random_load(50.0, 29'h200, 8, 1'b1, 50);
    periodic_bus.start();
    random_bus.start();
    #5.0e6;
    periodic_bus.start_measure();
    random_bus.start_measure();
    #40.0e6;
    periodic_load = periodic_bus.load_percent();
    random_load = random_bus.load_percent();

    $display("can_load: measured %0.2f %% and %0.2f %% over 40 ms, %0d and %0d frames", periodic_load, random_load,
             periodic_bus.frames_on_bus, random_bus.frames_on_bus);
    check(near(periodic_load, 80.0, 3.0), $sformatf("periodic load %0.2f %%, target 80 %%", periodic_load));
    check(near(random_load, 50.0, 10.0), $sformatf("random load %0.2f %%, target 50 %%", random_load));
    for (int c = 0; c < 2; c++) begin
      int on_bus = u_can.bus[c].frames_on_bus;
      int handed = u_can_block.rx_frames[c].size();
      check(handed <= on_bus && handed >= on_bus - 2,
            $sformatf("channel %0d: %0d frames on the bus, %0d handed over", c, on_bus, handed));
      check(u_can.bus[c].controller.rx_overflows == 0, $sformatf("channel %0d receive FIFO overflowed", c));
    end
  endtask

  task automatic test_can_error_retry();
    can_bus bus = u_can.bus[0];
    can_bus noisy = u_can.bus[1];
    can_node first;
    can_node second;
    int retries;

    $display("can_error_retry: two error frames destroy one frame, which is retried");
    first = bus.add_periodic(29'h055, 1'b0, 1'b0, 1'b0, 8, 1.0e9, 0.0);
    second = bus.add_periodic(29'h060, 1'b0, 1'b1, 1'b1, 4, 1.0e9, 0.0);
    first.start_ns = 10000.0;
    second.start_ns = 60000.0;
    bus.destroy_next(29'h055, 2);
    bus.start();

    $display("can_error_retry: random error frames on a second bus at 40 %% load");
    noisy.add_periodic_load(40.0, 29'h300, 8, 1'b0, 50);
    noisy.error_probability = 0.25;
    noisy.start();

    #20.0e6;
    check(bus.error_frames == 2, $sformatf("%0d error frames, expected 2", bus.error_frames));
    check(bus.log.size() == 2, $sformatf("%0d frames completed, expected 2", bus.log.size()));
    if (bus.log.size() == 2) begin
      check(bus.log[0].id == 29'h055 && bus.log[0].retries == 2,
            $sformatf("first frame id 0x%0h with %0d retries", bus.log[0].id, bus.log[0].retries));
      check(bus.log[1].id == 29'h060, "the second frame did not follow the retried one");
      check(bus.log[0].sof_ns - bus.log[0].queued_ns >= 2 * bus.timing.error_frame_ns(),
            "the retry came before two error frames had passed");
    end
    check(u_can_block.rx_frames[0].size() == 2, $sformatf("%0d frames handed over, expected 2",
                                                           u_can_block.rx_frames[0].size()));
    if (u_can_block.rx_frames[0].size() == 2) begin
      check(u_can_block.rx_frames[0][0].same_content(bus.log[0]), "the retried frame was handed over changed");
    end

    retries = 0;
    foreach (noisy.log[i]) retries += noisy.log[i].retries;
    foreach (noisy.nodes[n]) foreach (noisy.nodes[n].pending[i]) retries += noisy.nodes[n].pending[i].retries;

    $display("can_error_retry: noisy bus %0d frames, %0d error frames, %0d retries", noisy.log.size(),
             noisy.error_frames, retries);
    check(noisy.error_frames > 0, "no error frame on the noisy bus");
    check(near(real'(noisy.error_frames) / (noisy.error_frames + noisy.log.size()), 0.25, 0.1),
          "error frame share far from 25 %");
    check(noisy.error_frames == retries, $sformatf("%0d error frames but %0d retries", noisy.error_frames, retries));
    check(u_can_block.rx_frames[1].size() >= noisy.log.size() - 1 && u_can_block.rx_frames[1].size() <= noisy.log.size(),
          $sformatf("%0d frames handed over, %0d completed", u_can_block.rx_frames[1].size(), noisy.log.size()));
    foreach (u_can_block.rx_frames[1][i]) begin
      check(u_can_block.rx_frames[1][i].same_content(noisy.log[i]), $sformatf("frame %0d handed over changed", i));
    end
  endtask

  task automatic test_can_transmit();
    can_bus bus = u_can.bus[0];
    can_node blocker;
    bit [28:0] ordered_ids[3] = '{29'h100, 29'h200, 29'h300};
    bit [3:0] ordered_tags[3] = '{4'd2, 4'd3, 4'd1};
    can_frame queued[$];
    int start;

    $display("can_transmit: three frames held at once go out in ID order");
    blocker = bus.add_periodic(29'h050, 1'b0, 1'b1, 1'b0, 15, 1.0e9, 0.0);
    blocker.start_ns = 10000.0;
    u_can.vif[0].tx_buffers = 3;
    bus.start();
    #20000;
    u_can_block.tx_queue[0].push_back(make_can(29'h300, 1'b0, 1'b0, 1'b0, 8, 4'd1));
    u_can_block.tx_queue[0].push_back(make_can(29'h100, 1'b0, 1'b1, 1'b1, 12, 4'd2));
    u_can_block.tx_queue[0].push_back(make_can(29'h200, 1'b0, 1'b1, 1'b0, 3, 4'd3));
    while (u_can_block.statuses[0].size() < 3 && $realtime < 5.0e6) #1000;
    check(bus.log.size() == 4, $sformatf("%0d frames on the bus, expected 4", bus.log.size()));
    for (int i = 0; i < 3 && i + 1 < bus.log.size(); i++) begin
      check(bus.log[i+1].id == ordered_ids[i], $sformatf("bus frame %0d id 0x%0h, expected 0x%0h", i + 1,
                                                         bus.log[i+1].id, ordered_ids[i]));
    end
    for (int i = 0; i < 3 && i < u_can_block.statuses[0].size(); i++) begin
      check(u_can_block.statuses[0][i].tag == ordered_tags[i] && u_can_block.statuses[0][i].done,
            $sformatf("status %0d tag %0d done %0d, expected tag %0d done", i, u_can_block.statuses[0][i].tag,
                      u_can_block.statuses[0][i].done, ordered_tags[i]));
    end

    $display("can_transmit: one buffer, a stalled handover and background traffic");
    u_can.vif[0].tx_buffers = 1;
    u_can.vif[0].tx_stall_percent = 40;

    // Start a background node
    void'(bus.add_periodic(29'h700, 1'b0, 1'b0, 1'b0, 8, 500.0e3, 0.0));
    bus.nodes[bus.nodes.size()-1].start_ns = 0.0;
    fork
      bus.nodes[bus.nodes.size()-1].run();
    join_none

    // Queue eight frames behind it
    start = bus.controller.taken.size();
    for (int i = 0; i < 8; i++) begin
      bit ide = (i % 3 == 2);
      bit fdf = (i % 2 == 1);
      bit [28:0] id = ide ? 29'h1000000 + 29'(i) : 29'h120 + 29'(i);
      queued.push_back(make_can(id, ide, fdf, fdf, (5 * i + 3) % 16, 4'(4 + i)));
      u_can_block.tx_queue[0].push_back(queued[i]);
    end

    // Wait for the statuses, then check the frames and their order
    while (u_can_block.statuses[0].size() < 11 && $realtime < 30.0e6) #1000;
    check(u_can_block.statuses[0].size() == 11, $sformatf("%0d statuses, expected 11", u_can_block.statuses[0].size()));
    check(bus.controller.taken.size() == start + 8, "the controller did not take eight frames");
    for (int i = 0; i < 8 && start + i < bus.controller.taken.size(); i++) begin
      can_frame taken = bus.controller.taken[start+i];
      check(taken.tag == 4'(4 + i) && taken.done && !taken.aborted, $sformatf("frame with tag %0d not sent", 4 + i));
      check(taken.taken_ns <= taken.sof_ns && taken.sof_ns < taken.eof_ns,
            $sformatf("tag %0d: handover %0.0f, SOF %0.0f, EOF %0.0f", taken.tag, taken.taken_ns, taken.sof_ns,
                      taken.eof_ns));
      if (3 + i < u_can_block.statuses[0].size()) begin
        check(u_can_block.statuses[0][3+i].tag == 4'(4 + i) && u_can_block.statuses[0][3+i].done,
              $sformatf("status %0d out of order", 3 + i));
        check(u_can_block.statuses[0][3+i].sim_ns >= taken.eof_ns, "status before the frame ended on the bus");
      end
    end
    for (int i = 0; i < queued.size() && start + i < bus.controller.taken.size(); i++) begin
      check(bus.controller.taken[start+i].same_content(queued[i]), $sformatf("frame with tag %0d changed: %s, sent %s",
            queued[i].tag, bus.controller.taken[start+i].describe(), queued[i].describe()));
    end

    check(u_can_block.ready_low_clocks[0] > 0, "the handover was never stalled");
    check(u_can.vif[0].protocol_errors == 0, "handover protocol errors reported");
  endtask

  task automatic test_can_abort();
    can_bus bus = u_can.bus[1];
    can_node babbler;
    real abort_ns;

    $display("can_abort: a frame that cannot win arbitration is aborted on request");
    babbler = bus.add_babbler(29'h001, 1'b0, 1'b1, 15);
    babbler.stop_ns = 2.0e6;
    bus.start();
    #100000;
    u_can_block.tx_queue[1].push_back(make_can(29'h100, 1'b0, 1'b0, 1'b0, 8, 4'd5));
    #900000;
    abort_ns = $realtime;
    u_can_block.abort[1] = 1'b1;
    while (u_can_block.statuses[1].size() < 1 && $realtime < abort_ns + 10000.0) #10;
    u_can_block.abort[1] = 1'b0;
    check(u_can_block.statuses[1].size() == 1, "no status after the abort request");
    if (u_can_block.statuses[1].size() == 1) begin
      check(u_can_block.statuses[1][0].tag == 4'd5 && !u_can_block.statuses[1][0].done,
            $sformatf("status tag %0d done %0d, expected tag 5 aborted", u_can_block.statuses[1][0].tag,
                      u_can_block.statuses[1][0].done));
      check(u_can_block.statuses[1][0].sim_ns - abort_ns <= 5 * CLOCK_NS,
            $sformatf("abort took %0.1f ns", u_can_block.statuses[1][0].sim_ns - abort_ns));
    end

    $display("can_abort: after the babbler stops the next frame goes through");
    #2.0e6;
    u_can_block.tx_queue[1].push_back(make_can(29'h100, 1'b0, 1'b0, 1'b0, 8, 4'd6));
    while (u_can_block.statuses[1].size() < 2 && $realtime < 6.0e6) #1000;

    $display("can_abort: an abort request for a frame already on the bus is not honoured");
    u_can_block.tx_queue[1].push_back(make_can(29'h123, 1'b0, 1'b1, 1'b1, 15, 4'd7));
    while (bus.controller.taken.size() < 3) #100;
    #20000;
    check(bus.busy, "the frame is not on the bus");
    u_can_block.abort[1] = 1'b1;
    while (u_can_block.statuses[1].size() < 3 && $realtime < 8.0e6) #100;
    u_can_block.abort[1] = 1'b0;

    $display("can_abort: a status for a tag the controller does not hold");
    bus.controller.inject_status(4'd9, 1'b1);
    clocks(4);
    check(u_can_block.statuses[1].size() == 4, $sformatf("%0d statuses, expected 4", u_can_block.statuses[1].size()));
    if (u_can_block.statuses[1].size() == 4) begin
      check(u_can_block.statuses[1][1].tag == 4'd6 && u_can_block.statuses[1][1].done, "tag 6 not sent");
      check(u_can_block.statuses[1][2].tag == 4'd7 && u_can_block.statuses[1][2].done,
            "the frame on the bus was aborted");
      check(u_can_block.statuses[1][3].tag == 4'd9, "the injected status did not arrive");
    end
    check(bus.controller.statuses_aborted == 1, $sformatf("%0d aborts, expected 1", bus.controller.statuses_aborted));
  endtask

  task automatic test_can_reset();
    can_bus bus = u_can.bus[0];
    can_controller controller = bus.controller;
    int resets = 0;
    int cut = 0;
    int matched = 0;
    int index = 0;

    $display("can_reset: resets of the block in mid-frame on the transmit and the receive handover");
    bus.add_random_load(60.0, 29'h200, 6, 1'b0, 100);
    u_can.vif[0].tx_stall_percent = 70;
    u_can.vif[0].rx_gap_percent = 60;
    bus.start();
    for (int i = 0; i < 24; i++) u_can_block.tx_queue[0].push_back(make_can(29'h600 + 29'(i), 1'b0, 1'b1, 1'b1, 15, 4'(i)));
    // Alternate resets in a transmit handover and in a receive handover
    while (resets < 4 && $realtime < 20.0e6) begin
      bit receive_open;
      int oldest;
      @(posedge clk);
      oldest = controller.handed.size() - controller.rx_frames_open;
      receive_open = controller.rx_frames_open > 0 && controller.handed[oldest].header_taken_ns > 0.0;
      if ((resets % 2 == 0) ? u_can_block.tx_beat[0] > 2 : receive_open) begin
        $display("can_reset: reset %0d at %0.0f ns in a %0s handover", resets, $realtime,
                 (resets % 2 == 0) ? "transmit" : "receive");
        apply_reset(10);
        resets++;
        #100000;
      end
    end
    #2.0e6;
    while (u_can_block.tx_queue[0].size() > 0 && $realtime < 30.0e6) #10000;
    #1.0e6;

    // Every frame handed over whole reaches the block once, and a frame cut by a reset never does
    foreach (controller.handed[i]) begin
      can_frame frame = controller.handed[i];
      if (frame.handover_ns == 0.0) continue;
      if (frame.cut_by_reset) begin
        cut++;
        continue;
      end
      if (index < u_can_block.rx_frames[0].size() && u_can_block.rx_frames[0][index].same_content(frame)) begin
        matched++;
        index++;
      end else begin
        fail($sformatf("handed frame %0d (%s) did not reach the block in order", i, frame.describe()));
      end
    end

    $display("can_reset: %0d resets, %0d receive frames cut, %0d whole; %0d transmit frames abandoned, %0d dropped by the controller",
             resets, cut, matched, u_can_block.abandoned[0], controller.frames_cut_by_reset);
    check(resets == 4, $sformatf("only %0d resets found a handover in mid-frame", resets));
    check(index == u_can_block.rx_frames[0].size(), "the block got frames that were not handed over whole");
    check(cut >= 1, "no receive frame was cut by a reset");
    check(u_can_block.abandoned[0] >= 1 && controller.frames_cut_by_reset == u_can_block.abandoned[0],
          "transmit frames cut by reset were not dropped by the controller");
    check(controller.malformed_from_block == 0, "a frame cut by reset was reported as malformed");
    check(controller.taken.size() == 24 - u_can_block.abandoned[0], $sformatf("%0d whole frames taken",
                                                                            controller.taken.size()));
  endtask

  // MAC merge tests

  task automatic check_port_frames(int port, eth_frame sent[$], int lane);
    int seen = 0;
    foreach (u_eth.port[port].sent[i]) begin
      eth_frame frame = u_eth.port[port].sent[i];
      if (frame.express != (lane == 0)) continue;
      if (seen < sent.size()) begin
        byte unsigned on_wire[$] = sent[seen].data;
        padded(on_wire);
        check(same_bytes(frame.data, sent[seen].data), $sformatf("%s frame %0d changed at the client",
                                                                 lane ? "preemptable" : "express", seen));
        check(same_bytes(frame.wire_data, on_wire), $sformatf("%s frame %0d changed on the wire",
                                                           lane ? "preemptable" : "express", seen));
      end
      seen++;
    end
    check(seen == sent.size(), $sformatf("%0d %s frames seen, %0d sent", seen, lane ? "preemptable" : "express",
                                         sent.size()));
  endtask

  task automatic test_mac_preemption();
    eth_port port = u_eth.port[0];
    eth_frame preempt_sent[$];
    eth_frame express_sent[$];
    int lengths[12] = '{1500, 1000, 700, 200, 119, 64, 1500, 121, 60, 1200, 1500, 400};
    int fragmented = 0;
    real worst_wait = 0.0;

    for (int pass = 0; pass < 2; pass++) begin
      $display("mac_preemption: pass %0d, preemptable frames with express frames every 8 us%s", pass,
               pass ? ", random tready stalls" : "");
      if (pass == 1) port.set_stall(25, 25);
      port.sent.delete();
      preempt_sent.delete();
      express_sent.delete();
      foreach (lengths[i]) begin
        eth_frame frame = make_eth(lengths[i], byte'(i));
        preempt_sent.push_back(frame);
        u_eth_block.tx_queue[0][1].push_back(frame);
      end
      for (int i = 0; i < 12; i++) begin
        eth_frame frame = make_eth((i % 3 == 0) ? 64 : 100 + i, byte'(100 + i));
        #((i == 0) ? 2000.0 : 8000.0);
        express_sent.push_back(frame);
        u_eth_block.tx_queue[0][0].push_back(frame);
      end
      while (port.sent.size() < 24 && $realtime < 1.0e6 * (pass + 1)) #1000;
      check_port_frames(0, express_sent, 0);
      check_port_frames(0, preempt_sent, 1);

      foreach (port.sent[i]) begin
        eth_frame frame = port.sent[i];
        if (frame.express) begin
          real wait_ns = frame.wire_start_ns - frame.first_ns;
          if (wait_ns > worst_wait) worst_wait = wait_ns;
          check(wait_ns <= EXPRESS_WAIT_BYTES * BYTE_NS + 2 * BYTE_NS,
                $sformatf("express frame waited %0.0f ns for the wire", wait_ns));
          check(frame.fragments == 1, "an express frame was fragmented");
        end else if (frame.fragments > 1) begin
          fragmented++;
          foreach (frame.mpackets[m]) begin
            eth_mpacket packet = frame.mpackets[m];
            check(packet.data.size() >= MIN_FRAGMENT_BYTES, $sformatf("fragment of %0d bytes", packet.data.size()));
            check(packet.continuation == (m > 0) && packet.last_fragment == (m == frame.mpackets.size() - 1),
                  "fragment start and end marks are wrong");
            check(m == 0 || packet.fragment_count == (m - 1) % 4, "fragment count out of sequence");
          end
        end
        foreach (frame.mpackets[m]) begin
          eth_mpacket packet = frame.mpackets[m];
          real expected = (HEADER_BYTES + packet.data.size() + FCS_BYTES - 1) * BYTE_NS;
          check(near(packet.end_ns - packet.start_ns, expected, BYTE_NS),
                $sformatf("mPacket of %0d bytes took %0.0f ns on the wire", packet.data.size(),
                          packet.end_ns - packet.start_ns));
        end
      end
      check(port.reassembly_errors == 0, "reassembly errors reported");
      check(u_eth.vif[0].protocol_errors == 0, "client protocol errors reported");
    end

    $display("mac_preemption: %0d preemptable frames fragmented, longest express wait %0.0f ns", fragmented, worst_wait);
    check(fragmented >= 4, $sformatf("only %0d preemptable frames were fragmented", fragmented));
  endtask

  task automatic test_mac_hold();
    eth_port port = u_eth.port[1];
    eth_frame preempt_sent[$];
    eth_frame express_sent[$];
    int cut_count = 0;

    $display("mac_hold: hold raised six times over back-to-back preemptable frames");
    for (int i = 0; i < 20; i++) begin
      eth_frame frame = make_eth(1500 - 37 * i, byte'(i));
      preempt_sent.push_back(frame);
      u_eth_block.tx_queue[1][1].push_back(frame);
    end
    for (int i = 0; i < 6; i++) begin
      #(7000.0 + 531.0 * i);
      u_eth_block.hold[1] = 1'b1;
      #3000.0;
      if (i % 2 == 0) begin
        eth_frame frame = make_eth(80, byte'(200 + i));
        express_sent.push_back(frame);
        u_eth_block.tx_queue[1][0].push_back(frame);
      end
      #3000.0;
      u_eth_block.hold[1] = 1'b0;
    end
    while (port.sent.size() < 23 && $realtime < 1.0e6) #1000;
    check_port_frames(1, preempt_sent, 1);
    check_port_frames(1, express_sent, 0);

    check(hold_rise_ns[1].size() == 6 && hold_fall_ns[1].size() == 6, "six hold pulses not seen at the pins");
    check(port.hold_count() == 6, $sformatf("%0d hold records, expected 6", port.hold_count()));
    for (int h = 0; h < port.hold_count() && h < hold_rise_ns[1].size(); h++) begin
      hold_record_t record = port.hold_record(h);

      $display("mac_hold: hold %0d rose at %0.0f ns, wire free of preemptable traffic after %0.0f ns%s", h,
               record.rise_ns, record.idle_ns, record.cut ? ", fragment cut" : "");
      check(record.idle_ns >= 0.0 && record.idle_ns <= EXPRESS_WAIT_BYTES * BYTE_NS + 2 * BYTE_NS,
            $sformatf("hold %0d took %0.0f ns to clear the wire", h, record.idle_ns));
      if (record.cut) cut_count++;
    end
    foreach (port.sent[i]) begin
      foreach (port.sent[i].mpackets[m]) begin
        eth_mpacket packet = port.sent[i].mpackets[m];
        if (packet.express) continue;
        for (int h = 0; h < hold_rise_ns[1].size() && h < hold_fall_ns[1].size(); h++) begin
          check(!(packet.start_ns > hold_rise_ns[1][h] + BYTE_NS + CLOCK_NS && packet.start_ns < hold_fall_ns[1][h]),
                $sformatf("a preemptable mPacket started at %0.0f ns inside hold %0d", packet.start_ns, h));
        end
      end
    end
    check(cut_count >= 3, $sformatf("hold cut only %0d fragments", cut_count));
    check(port.reassembly_errors == 0, "reassembly errors reported");
  endtask

  // Link tests

  task automatic test_link_rates();
    localparam int FRAMES = 20000;
    eth_link link_a = new("link_a", 11);
    eth_link link_b = new("link_b", 22);
    eth_link link_again = new("link_a_again", 11);
    eth_link link_outage = new("link_outage", 33);
    eth_collector collected_a = new();
    eth_collector collected_b = new();
    eth_collector collected_outage = new();
    int lost_both = 0;
    int differ = 0;
    int outage_expected = 0;
    real loss_sigma = $sqrt(0.02 * 0.98 / FRAMES);
    real duplicate_sigma = $sqrt(0.01 * 0.99 / FRAMES);
    real error_sigma = $sqrt(0.05 * 0.95 / FRAMES);
    bit delay_ok = 1'b1;

    $display("link_rates: %0d frames through two links with 2 %% loss and 1 %% duplication", FRAMES);
    link_a.loss_probability = 0.02;
    link_a.duplicate_probability = 0.01;
    link_a.error_probability = 0.05;
    link_a.delay_ns = 2500.0;
    link_a.destination_sink = collected_a;
    link_b.loss_probability = 0.02;
    link_b.duplicate_probability = 0.01;
    link_b.destination_sink = collected_b;
    link_again.loss_probability = 0.02;
    link_again.duplicate_probability = 0.01;
    link_again.error_probability = 0.05;
    link_outage.add_outage(5.0e6, 6.0e6);
    link_outage.destination_sink = collected_outage;

    for (int i = 0; i < FRAMES; i++) begin
      eth_frame frame = make_eth(64, 8'h00);
      frame.serial = i;
      frame.wire_start_ns = 1000.0 * i;
      frame.wire_end_ns = frame.wire_start_ns + 84.0 * BYTE_NS - GAP_BYTES * BYTE_NS;
      link_a.put(frame.copy());
      link_b.put(frame.copy());
      link_again.put(frame.copy());
      link_outage.put(frame.copy());
      if (frame.wire_start_ns >= 5.0e6 && frame.wire_start_ns < 6.0e6) outage_expected++;
    end
    for (int i = 0; i < FRAMES; i++) begin
      bit gone_a = link_a.log[i].fate == "lost";
      bit gone_b = link_b.log[i].fate == "lost";
      if (gone_a && gone_b) lost_both++;
      if (link_a.log[i].fate != link_again.log[i].fate) differ++;
    end
    foreach (collected_a.frames[i]) begin
      eth_frame frame = collected_a.frames[i];
      real span = frame.wire_end_ns - frame.wire_start_ns + GAP_BYTES * BYTE_NS;
      if (!near(frame.arrival_ns, frame.wire_start_ns + 2500.0 + frame.copy_index * span, 0.01)) delay_ok = 1'b0;
    end

    $display("link_rates: link a lost %0d, duplicated %0d, errored %0d; link b lost %0d, duplicated %0d; both lost %0d",
             link_a.lost, link_a.duplicated, link_a.errored, link_b.lost, link_b.duplicated, lost_both);
    check(near(link_a.loss_rate(), 0.02, 4 * loss_sigma), $sformatf("link a loss rate %0.4f", link_a.loss_rate()));
    check(near(link_b.loss_rate(), 0.02, 4 * loss_sigma), $sformatf("link b loss rate %0.4f", link_b.loss_rate()));
    check(near(link_a.duplicate_rate(), 0.01, 4 * duplicate_sigma),
          $sformatf("link a duplication rate %0.4f", link_a.duplicate_rate()));
    check(near(link_b.duplicate_rate(), 0.01, 4 * duplicate_sigma),
          $sformatf("link b duplication rate %0.4f", link_b.duplicate_rate()));
    check(near(real'(link_a.errored) / link_a.delivered, 0.05, 4 * error_sigma),
          $sformatf("link a error rate %0.4f", real'(link_a.errored) / link_a.delivered));
    check(lost_both <= 20, $sformatf("%0d frames lost on both links, about 8 expected if independent", lost_both));
    check(collected_a.frames.size() == FRAMES - link_a.lost + link_a.duplicated, "link a delivered the wrong count");
    check(delay_ok, "link a delivered a frame at the wrong time");
    check(differ == 0, $sformatf("the same seed gave %0d different fates", differ));
    check(link_outage.outage_lost == outage_expected && link_outage.lost == 0
          && collected_outage.frames.size() == FRAMES - outage_expected,
          $sformatf("outage dropped %0d frames, expected %0d", link_outage.outage_lost, outage_expected));
  endtask

  task automatic test_link_receive();
    eth_port sender = u_eth.port[0];
    eth_port receiver = u_eth.port[1];
    eth_link link = new("link_a", 7);
    eth_frame delivered[2][$];
    eth_frame tail_frame;
    eth_frame after_reset;
    byte unsigned bytes[$];
    int delivered_count;

    $display("link_receive: port A sends through a lossy link into the receive lanes of port B");
    sync_receive(1);
    link.delay_ns = 2000.0;
    link.loss_probability = 0.1;
    link.duplicate_probability = 0.1;
    link.error_probability = 0.1;
    link.destination = receiver;
    sender.sinks.push_back(link);
    for (int i = 0; i < 30; i++) begin
      u_eth_block.tx_queue[0][i % 3 == 0 ? 0 : 1].push_back(make_eth((i % 3 == 0) ? 64 + i : 200 + 45 * i, byte'(i)));
    end
    while (sender.sent.size() < 30 && $realtime < 1.0e6) #1000;
    #20000;

    foreach (receiver.received[i]) begin
      if (receiver.received[i].fate != "") begin
        delivered[receiver.received[i].express ? 0 : 1].push_back(receiver.received[i]);
      end
    end
    delivered_count = delivered[0].size() + delivered[1].size();

    $display("link_receive: %0d sent, %0d lost, %0d duplicated, %0d errored, %0d delivered", link.frames_in, link.lost,
             link.duplicated, link.errored, delivered_count);
    check(delivered_count == link.delivered, "the receive lanes got a different count than the link delivered");
    for (int lane = 0; lane < 2; lane++) begin
      check(u_eth_block.rx_frames[1][lane].size() == delivered[lane].size(),
            $sformatf("lane %0d took %0d frames, %0d delivered", lane, u_eth_block.rx_frames[1][lane].size(),
                      delivered[lane].size()));
      for (int i = 0; i < delivered[lane].size() && i < u_eth_block.rx_frames[1][lane].size(); i++) begin
        eth_frame seen = u_eth_block.rx_frames[1][lane][i];
        eth_frame want = delivered[lane][i];
        check(same_bytes(seen.data, want.wire_data), $sformatf("lane %0d frame %0d changed", lane, i));
        check(seen.bad == want.bad, $sformatf("lane %0d frame %0d tuser %0d, expected %0d", lane, i, seen.bad, want.bad));
        check(seen.rx_last_ns >= want.arrival_ns + (HEADER_BYTES + want.wire_data.size() + FCS_BYTES) * BYTE_NS - BYTE_NS,
              $sformatf("lane %0d frame %0d ended before its last byte arrived", lane, i));
      end
    end

    $display("link_receive: a reset while a frame waits, then a MAC that resumes in mid-frame");
    repeat (100) bytes.push_back(8'h5A);
    apply_reset(20);
    tail_frame = receiver.drive_tail(bytes, 1'b1, 40);
    after_reset = receiver.drive_bytes(bytes, 1'b1, 1'b0);
    while (after_reset.rx_last_ns == 0.0 && $realtime < 2.0e6) #1000;
    check(tail_frame.discarded_by_reset && !after_reset.discarded_by_reset,
          "the frame end after reset was not the one marked as discarded");
    check(u_eth_block.rx_frames[1][0].size() > 0
          && same_bytes(u_eth_block.rx_frames[1][0][u_eth_block.rx_frames[1][0].size()-1].data, bytes),
          "the frame after the resumed tail did not arrive whole");
    check(u_eth.vif[1].protocol_errors == 0, "receive protocol errors reported");
  endtask

  // Capture tests

  frame_fields field_table[int];

  // Queue a frame and remember the fields the capture must decode
  task automatic add_field_frame(int port, int lane, int label, int vid, int pcp, int rtag_sequence, int ethertype,
                                 int ptp_type, int ptp_sequence, int length);
    eth_frame frame = new();
    frame_fields fields = new();
    int offset;

    // Write the addresses
    repeat (6) frame.data.push_back(8'h02);
    frame.data.push_back(8'h02);
    repeat (4) frame.data.push_back(8'h00);
    frame.data.push_back(byte'(label));

    // Add the VLAN tag and the R-TAG
    if (vid >= 0) begin
      frame.data.push_back(8'h81);
      frame.data.push_back(8'h00);
      frame.data.push_back(byte'((pcp << 5) | (vid >> 8)));
      frame.data.push_back(byte'(vid));
    end
    if (rtag_sequence >= 0) begin
      frame.data.push_back(8'hF1);
      frame.data.push_back(8'hC1);
      frame.data.push_back(8'h00);
      frame.data.push_back(8'h00);
      frame.data.push_back(byte'(rtag_sequence >> 8));
      frame.data.push_back(byte'(rtag_sequence));
    end

    // Add the EtherType and the payload header
    frame.data.push_back(byte'(ethertype >> 8));
    frame.data.push_back(byte'(ethertype));
    offset = frame.data.size();
    if (ptp_type >= 0) begin
      // Peer delay messages and Delay_Resp are 54 bytes, the others 44
      int message_length = (ptp_type inside {2, 3, 9}) ? 54 : 44;
      frame.data.push_back(byte'(ptp_type));
      frame.data.push_back(8'h02);
      frame.data.push_back(8'h00);
      frame.data.push_back(byte'(message_length));
      repeat (26) frame.data.push_back(8'h00);
      frame.data.push_back(byte'(ptp_sequence >> 8));
      frame.data.push_back(byte'(ptp_sequence));
      repeat (message_length - 32) frame.data.push_back(8'h00);
    end else if (ethertype == 16'h88B5) begin
      frame.data.push_back(8'h01);
      repeat (15) frame.data.push_back(8'h00);
    end

    // Pad, then record the fields
    while (frame.data.size() < length) frame.data.push_back(byte'(frame.data.size()));
    fields.vid = vid;
    fields.pcp = (vid >= 0) ? pcp : ABSENT;
    fields.rtag_sequence = rtag_sequence;
    fields.ethertype = ethertype;
    fields.ptp_type = ptp_type;
    fields.ptp_sequence = (ptp_type >= 0) ? ptp_sequence : ABSENT;
    field_table[1000 * port + label] = fields;
    u_eth_block.tx_queue[port][lane].push_back(frame);
  endtask

  task automatic test_pcap_roundtrip();
    pcap_writer writer = new();
    expectation_writer wrong = new();
    frame_fields fields = new();
    pcap_reader reader = new();
    byte unsigned data[$];
    longint unsigned timestamp_ns;
    int status;
    int frames_read;

    $display("pcap_roundtrip: containers, PTP and plain frames on both ports into %s", outdir);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(u_eth.port[p].start_capture(outdir), "cannot start the capture");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < 6; i++) begin
        add_field_frame(p, 0, 10 * i + 0, 100 + i, i % 8, 1000 + 7 * i, 16'h88B5, -1, -1, 60 + 40 * i);
        add_field_frame(p, 1, 10 * i + 1, 200 + i, 7 - i, 65530 + i, 16'h88B5, -1, -1, 700 + 150 * i);
        add_field_frame(p, 0, 10 * i + 2, -1, 0, -1, 16'h88F7, i % 4, 300 + i, 60);
        add_field_frame(p, 1, 10 * i + 3, 5, 6, -1, 16'h88F7, 8 + i % 2, 400 + i, 90);
        add_field_frame(p, 0, 10 * i + 4, -1, 0, -1, 16'h0800, -1, -1, 60 + i);
        add_field_frame(p, 1, 10 * i + 5, 4095 - i, 3, -1, 16'h0800, -1, -1, 300);
      end
    end
    while ((u_eth.port[0].sent.size() < 36 || u_eth.port[1].sent.size() < 36) && $realtime < 2.0e6) #1000;

    // Give port B the expected fields from the table, not from the captured bytes
    foreach (u_eth.port[1].sent[i]) begin
      eth_frame frame = u_eth.port[1].sent[i];
      frame_fields want = new();
      frame_fields source = field_table[1000 + int'(frame.data[11])];
      want.frame = frame.pcap_number;
      want.vid = source.vid;
      want.pcp = source.pcp;
      want.rtag_sequence = source.rtag_sequence;
      want.ethertype = source.ethertype;
      want.ptp_type = source.ptp_type;
      want.ptp_sequence = source.ptp_sequence;
      u_eth.port[1].expect_fields(want);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      status = u_eth.port[p].finish_capture();
      check(status == 0, $sformatf("tshark check of port %0d returned %0d", p, status));
    end

    $display("pcap_roundtrip: reading port_a.pcap back");
    check(reader.open({outdir, "/port_a.pcap"}), "cannot reopen port_a.pcap");
    frames_read = 0;
    while (reader.next(data, timestamp_ns)) begin
      if (frames_read < u_eth.port[0].sent.size()) begin
        eth_frame frame = u_eth.port[0].sent[frames_read];
        check(same_bytes(data, frame.wire_data), $sformatf("pcap frame %0d differs from the wire", frames_read + 1));
        check(timestamp_ns == longint'(frame.first_block_ns), $sformatf("pcap frame %0d has time %0d, expected %0d",
                                                                        frames_read + 1, timestamp_ns,
                                                                        frame.first_block_ns));
      end
      frames_read++;
    end
    reader.close();
    check(frames_read == 36, $sformatf("%0d frames read back, expected 36", frames_read));

    $display("pcap_roundtrip: the check must fail on a wrong expectation and on a missing file");
    data.delete();
    for (int i = 0; i < 64; i++) data.push_back(8'h02);
    data[12] = 8'h81;
    data[13] = 8'h00;
    data[14] = 8'h00;
    data[15] = 8'd100;
    data[16] = 8'h08;
    data[17] = 8'h00;
    check(writer.open({outdir, "/wrong.pcap"}) && wrong.open({outdir, "/wrong.expected.csv"}), "cannot write files");
    fields.frame = writer.write(data, 64'd5);
    fields.parse(data);
    fields.vid = 101;
    wrong.add(fields);
    writer.close();
    wrong.close();
    status = decode_status({outdir, "/wrong.pcap"}, {outdir, "/wrong.expected.csv"});
    check(status == 1, $sformatf("a wrong VID gave status %0d, expected 1", status));
    status = decode_status({outdir, "/missing.pcap"}, {outdir, "/wrong.expected.csv"});
    check(status == 2, $sformatf("a missing capture gave status %0d, expected 2", status));
  endtask

  // Case tests

  task automatic check_case_frame(string name, case_frame frame);
    byte unsigned bytes[$] = frame.data;
    int size = bytes.size();
    string label = $sformatf("%s frame %0d", name, frame.number);
    int version;
    int count;
    int record_bytes;
    int walked;
    int offset;
    int reason;
    bit truncated;
    bit dlc_bad;
    case_record records[$];

    if (frame.kind != "container") begin
      check(frame.verdict == "other" && frame.records.size() == 0, {label, ": a frame that is not a container has a verdict"});
      check(!(size >= 24 && {bytes[12], bytes[13]} == 16'h8100 && {bytes[16], bytes[17]} == 16'hF1C1
              && {bytes[22], bytes[23]} == 16'h88B5), {label, ": marked as not a container but is one"});
      if (frame.kind == "ptp") begin
        int type_offset = ({bytes[12], bytes[13]} == 16'h8100) ? 16 : 12;
        check({bytes[type_offset], bytes[type_offset+1]} == 16'h88F7, {label, ": PTP frame without EtherType 0x88F7"});
      end
      return;
    end

    // Compare the header fields with the expectation line
    check(size >= 60 && size <= 1518, $sformatf("%s: %0d bytes", label, size));
    check({bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]} == frame.destination, {label, ": destination"});
    check({bytes[12], bytes[13]} == 16'h8100 && {bytes[16], bytes[17]} == 16'hF1C1 && {bytes[22], bytes[23]} == 16'h88B5,
          {label, ": tags"});
    check(bytes[14][7:5] == frame.pcp && {bytes[14][3:0], bytes[15]} == frame.vid, {label, ": VLAN tag"});
    check({bytes[18], bytes[19]} == 0 && {bytes[20], bytes[21]} == frame.rtag_sequence, {label, ": R-TAG"});
    version = bytes[24];
    count = bytes[27];
    record_bytes = {bytes[28], bytes[29]};
    check(bytes[26] == frame.handle && count == frame.record_count && record_bytes == frame.record_bytes,
          {label, ": header against its expectation"});
    check({bytes[32], bytes[33], bytes[34], bytes[35], bytes[36], bytes[37], bytes[38], bytes[39]} == frame.container_time,
          {label, ": container time"});

    // Walk the records and find the first defect, in check order (version, record bytes against
    // the frame, a record past the record bytes, DLC, count)
    walked = 0;
    offset = 40;
    truncated = 1'b0;
    dlc_bad = 1'b0;
    while (offset < 40 + record_bytes && offset < size) begin
      case_record record = new();
      int length = bytes[offset];
      if (length == 0 || offset + length > 40 + record_bytes || offset + length > size) begin
        truncated = 1'b1;
        break;
      end
      record.channel = bytes[offset+1][7:5];
      record.ide = bytes[offset+1][4];
      record.fdf = bytes[offset+1][3];
      record.brs = bytes[offset+1][2];
      record.esi = bytes[offset+1][1];
      record.dlc = bytes[offset+2][7:4];
      record.id = {bytes[offset+4][4:0], bytes[offset+5], bytes[offset+6], bytes[offset+7]};
      record.timestamp = {bytes[offset+8], bytes[offset+9], bytes[offset+10], bytes[offset+11]};
      for (int i = 0; i < dlc_bytes(record.fdf, record.dlc) && 12 + i < length; i++) begin
        record.data.push_back(bytes[offset+12+i]);
      end
      if (length != 12 + (dlc_bytes(record.fdf, record.dlc) + 3) / 4 * 4) dlc_bad = 1'b1;
      records.push_back(record);
      walked++;
      offset += length;
    end
    if (version != 1) reason = 14;
    else if (40 + record_bytes > size || record_bytes > 1476 || record_bytes % 4 != 0) reason = 15;
    else if (truncated) reason = 18;
    else if (dlc_bad) reason = 17;
    else if (walked != count) reason = 16;
    else if (frame.bad) reason = 8;
    else reason = 0;

    if (frame.verdict == "accept") begin
      check(reason == 0, $sformatf("%s: accepted in the case file but has defect %0d", label, reason));
      check(records.size() == frame.records.size(), {label, ": record count against the case file"});
      for (int i = 0; i < records.size() && i < frame.records.size(); i++) begin
        case_record want = frame.records[i];
        check(records[i].channel == want.channel && records[i].ide == want.ide && records[i].fdf == want.fdf
              && records[i].brs == want.brs && records[i].esi == want.esi && records[i].dlc == want.dlc
              && records[i].id == want.id && records[i].timestamp == want.timestamp
              && same_bytes(records[i].data, want.data), $sformatf("%s: record %0d differs from the case file", label, i));
      end
    end else begin
      check(frame.verdict == "drop" && reason == frame.reason,
            $sformatf("%s: defect %0d found, case file says %s %0d", label, reason, frame.verdict, frame.reason));
    end
  endtask

  task automatic test_cases_readback();
    int fd;
    string line;
    string name;
    string names[$];
    ingress_case cases[$];
    eth_port port = u_eth.port[0];
    int expected[2];
    int frames_per_lane[2] = '{0, 0};
    int total = 0;

    fd = $fopen("dv/tests/cases/index.txt", "r");
    check(fd != 0, "cannot open dv/tests/cases/index.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) > 0) begin
      if (line[0] == "#" || $sscanf(line, "%s", name) != 1) continue;
      names.push_back(name);
    end
    $fclose(fd);
    check(names.size() >= 10, $sformatf("only %0d cases listed", names.size()));

    foreach (names[i]) begin
      ingress_case loaded = new();
      check(loaded.load("dv/tests/cases", names[i]), {"cannot load case ", names[i]});

      $display("cases_readback: %s, %0d frames: %s", names[i], loaded.frames.size(), loaded.description);
      check(loaded.frames.size() > 0, {"case ", names[i], " has no frames"});
      foreach (loaded.frames[f]) check_case_frame(names[i], loaded.frames[f]);
      cases.push_back(loaded);
    end

    $display("cases_readback: driving every case into the receive lanes of port A");
    sync_receive(0);
    expected = '{u_eth_block.rx_frames[0][0].size(), u_eth_block.rx_frames[0][1].size()};
    foreach (cases[c]) begin
      eth_frame driven[$];
      port.drive_case(cases[c], driven);
      foreach (driven[f]) begin
        expected[driven[f].express ? 0 : 1]++;
        frames_per_lane[driven[f].express ? 0 : 1]++;
        total++;
      end
    end
    while ((u_eth_block.rx_frames[0][0].size() < expected[0] || u_eth_block.rx_frames[0][1].size() < expected[1])
           && $realtime < 5.0e6) #1000;
    check(u_eth_block.rx_frames[0][0].size() == expected[0] && u_eth_block.rx_frames[0][1].size() == expected[1],
          "not every case frame arrived");

    // Compare the case frames in lane order
    begin
      int index[2];
      index[0] = expected[0] - frames_per_lane[0];
      index[1] = expected[1] - frames_per_lane[1];
      foreach (cases[c]) begin
        foreach (cases[c].frames[f]) begin
          case_frame frame = cases[c].frames[f];
          int lane = (frame.interface_name != "preempt") ? 0 : 1;
          if (index[lane] < u_eth_block.rx_frames[0][lane].size()) begin
            eth_frame seen = u_eth_block.rx_frames[0][lane][index[lane]];
            check(same_bytes(seen.data, frame.data) && seen.bad == frame.bad,
                  $sformatf("%s frame %0d arrived changed", cases[c].name, frame.number));
          end
          index[lane]++;
        end
      end
    end

    $display("cases_readback: %0d frames of %0d cases driven and received", total, cases.size());
  endtask

  // Host tests

  task automatic test_host_apb();
    host_bfm host = u_host.host;
    bit [31:0] model[16];
    bit [31:0] data;
    bit slverr;
    apb_response_t response;
    int id;
    real start_ns;
    bit ok;
    bit [127:0] entries[3];
    bit [127:0] entry;

    $display("host_apb: an access queued in reset completes right after the sweep");
    apply_reset(10);
    id = host.queue_access(1'b1, 16'h1000, 32'hA5A5_0000, 4'hF);
    host.wait_access(id, response);
    check(!response.slverr, "the first access after the sweep returned pslverr");
    check(response.done_ns - u_host_block.sweep_end_ns <= 3 * CLOCK_NS,
          $sformatf("the first access ended %0.1f ns after the sweep", response.done_ns - u_host_block.sweep_end_ns));
    model[0] = 32'hA5A5_0000;
    for (int register = 1; register < 16; register++) begin
      model[register] = $urandom;
      host.write(16'h1000 + 16'(register * 4), model[register], slverr);
    end

    $display("host_apb: 300 random accesses with idle clocks and wait states");
    host.idle_percent = 50;
    for (int i = 0; i < 300; i++) begin
      int register = $urandom_range(15);
      bit [15:0] address = 16'h1000 + 16'(register * 4);
      if ($urandom_range(1) == 1) begin
        bit [31:0] value = $urandom;
        host.write(address, value, slverr);
        model[register] = value;
        check(!slverr, "a plain write returned pslverr");
      end else begin
        host.read(address, data, slverr);
        check(!slverr && data == model[register], $sformatf("register %0d read 0x%08h, expected 0x%08h", register, data,
                                                            model[register]));
      end
    end

    $display("host_apb: pslverr for a read-only write and an unmapped window");
    host.write(16'h0000, 32'h1, slverr);
    check(slverr, "a write to a read-only register returned no pslverr");
    host.read(16'h0000, data, slverr);
    check(!slverr && data == 32'h4B47_5700, "the ID register read wrong");
    host.read(16'hE000, data, slverr);
    check(slverr, "an unmapped window returned no pslverr");

    $display("host_apb: table stage, commit and read back at the table register addresses");
    host.wait_init_done(ok);
    check(ok, "init done not seen");
    foreach (entries[i]) begin
      entries[i] = {$urandom, $urandom, $urandom, $urandom};
      host.table_stage(1, 3 + i, entries[i], ok);
      check(ok, "table stage refused");
    end
    host.table_read(1, 3, entry, ok);
    check(ok && entry != entries[0], "a staged entry was visible before the commit");
    host.commit(ok);
    check(ok && host.last_refused == 0, "commit did not finish cleanly");
    foreach (entries[i]) begin
      host.table_read(1, 3 + i, entry, ok);
      check(ok && entry == entries[i], $sformatf("table entry %0d read back wrong", 3 + i));
    end
    host.table_read(1, 16, entry, ok);
    check(!ok, "a read out of range was not refused");
    host.table_stage(1, 16, entries[0], ok);
    check(ok, "a staged write was checked before the commit");
    host.commit(ok);
    check(!ok && host.last_refused == 1, $sformatf("a commit with an out-of-range write gave ok %0d refused %0d", ok,
                                                   host.last_refused));

    $display("host_apb: back-to-back accesses without idle clocks or wait states");
    host.idle_percent = 0;
    u_host_block.max_wait = 0;
    @(posedge clk);
    start_ns = $realtime;
    for (int i = 0; i < 50; i++) id = host.queue_access(1'b1, 16'h1000 + 16'(4 * (i % 16)), 32'(i), 4'hF);
    host.wait_access(id, response);
    check(response.done_ns - start_ns <= (2 * 50 + 2) * CLOCK_NS,
          $sformatf("50 back-to-back writes took %0.0f ns", response.done_ns - start_ns));
    check(u_host.vif.apb_timeouts == 0, "an access timed out");
  endtask

  task automatic test_host_stream();
    host_bfm host = u_host.host;
    byte unsigned frames_in[$][$];
    byte unsigned frames_out[$][$];

    $display("host_stream: 20 raw frames each way with gaps and stalls");
    u_host.vif.in_gap_percent = 30;
    u_host.vif.out_stall_percent = 30;
    for (int i = 0; i < 20; i++) begin
      byte unsigned data[$];
      int length = 1 + $urandom_range(199);
      for (int j = 0; j < length; j++) data.push_back(byte'($urandom));
      frames_in.push_back(data);
      host.send(data);
      data.delete();
      length = 1 + $urandom_range(199);
      for (int j = 0; j < length; j++) data.push_back(byte'($urandom));
      frames_out.push_back(data);
      u_host_block.out_queue.push_back(data);
    end
    while ((u_host_block.in_frames.size() < 20 || host.received.size() < 20) && $realtime < 1.0e6) #1000;
    check(u_host_block.in_frames.size() == 20, $sformatf("%0d frames reached the block", u_host_block.in_frames.size()));
    check(host.received.size() == 20, $sformatf("%0d frames reached the host", host.received.size()));
    for (int i = 0; i < 20; i++) begin
      if (i < u_host_block.in_frames.size()) begin
        check(same_bytes(u_host_block.in_frames[i], frames_in[i]), $sformatf("host frame %0d in changed", i));
        check(host.sent[i].last_ns >= host.sent[i].first_ns && host.sent[i].last_ns > 0.0,
              $sformatf("host frame %0d in has no handover time", i));
      end
      if (i < host.received.size()) begin
        check(same_bytes(host.received[i].data, frames_out[i]), $sformatf("host frame %0d out changed", i));
      end
    end
  endtask

  // Run the selected test

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "can_arbitration";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = {"build/sim/tb_models/out/", test_name};
    void'($urandom(seed));

    $display("tb_models: test %s seed %0d", test_name, seed);
    if ($system({"mkdir -p ", outdir}) != 0) fail({"cannot create ", outdir});

    #1;
    u_can.build(seed);
    u_eth.build();
    u_host.build();
    apply_reset(20);
    clocks(100);

    case (test_name)
      "can_arbitration": test_can_arbitration();
      "can_babbler": test_can_babbler();
      "can_load": test_can_load();
      "can_error_retry": test_can_error_retry();
      "can_transmit": test_can_transmit();
      "can_abort": test_can_abort();
      "can_reset": test_can_reset();
      "mac_preemption": test_mac_preemption();
      "mac_hold": test_mac_hold();
      "link_rates": test_link_rates();
      "link_receive": test_link_receive();
      "pcap_roundtrip": test_pcap_roundtrip();
      "cases_readback": test_cases_readback();
      "host_apb": test_host_apb();
      "host_stream": test_host_stream();
      default: fail({"unknown test ", test_name});
    endcase

    for (int p = 0; p < NUM_PORTS; p++) begin
      check(u_eth.port[p].reassembly_errors == 0, $sformatf("port %0d reassembly errors", p));
      check(u_eth.vif[p].protocol_errors == 0, $sformatf("port %0d protocol errors", p));
    end
    for (int c = 0; c < NUM_CAN; c++) begin
      check(u_can.vif[c].protocol_errors == 0, $sformatf("channel %0d handover protocol errors", c));
      check(u_can.bus[c].collisions == 0, $sformatf("channel %0d ID collisions", c));
    end

    $display("tb_models: %0d checks, %0d errors, %0.3f ms simulated", checks, errors, $realtime / 1.0e6);
    if (checks == 0) fail("no check ran");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "test failed");
    end
  end

endmodule
