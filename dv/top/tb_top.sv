// Khondalite-GW top-level testbench

module tb;
  timeunit 1ns; timeprecision 1ps;
  import kgw_ref_pkg::*;
  import kgw_scoreboard_pkg::*;
  import can_bus_pkg::*;
  import eth_types_pkg::*;
  import eth_link_pkg::*;
  import host_bfm_pkg::*;
  import host_types_pkg::*;
  import pcap_pkg::*;

  localparam int CHANNELS = 6;
  localparam int PORTS = 2;
  localparam real CLOCK_NS = 3.0;

  // Register windows
  localparam bit [15:0] WINDOW_GLOBAL = 16'h0000;
  localparam bit [15:0] WINDOW_TIME = 16'h1000;
  localparam bit [15:0] WINDOW_CAN_INGRESS = 16'h2000;
  localparam bit [15:0] WINDOW_BUFFER = 16'h3000;
  localparam bit [15:0] WINDOW_PACKER = 16'h4000;
  localparam bit [15:0] WINDOW_FRER = 16'h5000;
  localparam bit [15:0] WINDOW_EGRESS[PORTS] = '{16'h6000, 16'h7000};
  localparam bit [15:0] WINDOW_STATS = 16'hC000;

  // Table ids
  localparam int TABLE_CAN_EXACT = 0;
  localparam int TABLE_CAN_MASKED = 1;
  localparam int TABLE_POLICER = 2;
  localparam int TABLE_CAN_DEFAULT = 3;
  localparam int TABLE_ACCOUNT = 4;
  localparam int TABLE_PACKER_STREAM = 5;
  localparam int TABLE_CALENDAR[PORTS] = '{6, 7};
  localparam int TABLE_FRER_STREAM = 8;
  localparam int TABLE_GATE_LIST[PORTS] = '{16, 17};
  localparam int TABLE_TC_CONFIG[PORTS] = '{18, 19};

  // Packer registers (word offsets)
  localparam int PACKER_STATUS = 'h000;
  localparam int PACKER_SOURCE_MAC_LOW[PORTS] = '{'h001, 'h003};
  localparam int PACKER_SOURCE_MAC_HIGH[PORTS] = '{'h002, 'h004};
  localparam int PACKER_QUANTUM_0 = 'h008;
  localparam int PACKER_CALENDAR_ADMIN_LENGTH[PORTS] = '{'h010, 'h012};
  localparam int PACKER_CALENDAR_OPERATING_LENGTH[PORTS] = '{'h011, 'h013};

  // CAN ingress registers (word offsets)
  localparam int CAN_INGRESS_CONTROL = 'h000;

  // Egress scheduler registers (word offsets)
  localparam int EGRESS_STATUS = 'h00;
  localparam int EGRESS_CYCLE_TIME = 'h01;
  localparam int EGRESS_BASE_TIME_LOW = 'h02;
  localparam int EGRESS_BASE_TIME_HIGH = 'h03;
  localparam int EGRESS_ENTRY_COUNT_0 = 'h04;
  localparam int EGRESS_HOLD_ADVANCE = 'h06;
  localparam int EGRESS_RELEASE_ADVANCE = 'h07;
  localparam int EGRESS_PACKING_LEAD = 'h08;
  localparam int EGRESS_BYTE_TIME = 'h09;
  localparam int EGRESS_CONFIG_CHANGE = 'h0B;
  localparam int EGRESS_NEXT_BASE_LOW = 'h0F;
  localparam int EGRESS_NEXT_BASE_HIGH = 'h10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLOCK_NS / 2.0) clk = ~clk;

  // Design ports
  logic [CHANNELS-1:0]             can_rx_valid;
  logic [CHANNELS-1:0]             can_rx_ready;
  logic [CHANNELS-1:0]             can_rx_first;
  logic [CHANNELS-1:0]             can_rx_last;
  logic [CHANNELS-1:0][31:0]       can_rx_data;
  logic [CHANNELS-1:0][28:0]       can_rx_id;
  logic [CHANNELS-1:0]             can_rx_ide;
  logic [CHANNELS-1:0]             can_rx_fdf;
  logic [CHANNELS-1:0]             can_rx_brs;
  logic [CHANNELS-1:0]             can_rx_esi;
  logic [CHANNELS-1:0][3:0]        can_rx_dlc;
  logic [CHANNELS-1:0][31:0]       can_rx_timestamp;
  logic [CHANNELS-1:0]             can_tx_valid;
  logic [CHANNELS-1:0]             can_tx_ready;
  logic [CHANNELS-1:0]             can_tx_first;
  logic [CHANNELS-1:0]             can_tx_last;
  logic [CHANNELS-1:0][31:0]       can_tx_data;
  logic [CHANNELS-1:0][28:0]       can_tx_id;
  logic [CHANNELS-1:0]             can_tx_ide;
  logic [CHANNELS-1:0]             can_tx_fdf;
  logic [CHANNELS-1:0]             can_tx_brs;
  logic [CHANNELS-1:0]             can_tx_esi;
  logic [CHANNELS-1:0][3:0]        can_tx_dlc;
  logic [CHANNELS-1:0][3:0]        can_tx_tag;
  logic [CHANNELS-1:0]             can_tx_status_valid;
  logic [CHANNELS-1:0][3:0]        can_tx_status_tag;
  logic [CHANNELS-1:0]             can_tx_status_done;
  logic [CHANNELS-1:0]             can_tx_abort_request;

  logic [PORTS-1:0][31:0]          eth_tx_express_tdata;
  logic [PORTS-1:0][3:0]           eth_tx_express_tkeep;
  logic [PORTS-1:0]                eth_tx_express_tlast;
  logic [PORTS-1:0]                eth_tx_express_tvalid;
  logic [PORTS-1:0]                eth_tx_express_tready;
  logic [PORTS-1:0][31:0]          eth_tx_preempt_tdata;
  logic [PORTS-1:0][3:0]           eth_tx_preempt_tkeep;
  logic [PORTS-1:0]                eth_tx_preempt_tlast;
  logic [PORTS-1:0]                eth_tx_preempt_tvalid;
  logic [PORTS-1:0]                eth_tx_preempt_tready;
  logic [PORTS-1:0][31:0]          eth_rx_express_tdata;
  logic [PORTS-1:0][3:0]           eth_rx_express_tkeep;
  logic [PORTS-1:0]                eth_rx_express_tlast;
  logic [PORTS-1:0]                eth_rx_express_tuser;
  logic [PORTS-1:0]                eth_rx_express_tvalid;
  logic [PORTS-1:0]                eth_rx_express_tready;
  logic [PORTS-1:0][31:0]          eth_rx_preempt_tdata;
  logic [PORTS-1:0][3:0]           eth_rx_preempt_tkeep;
  logic [PORTS-1:0]                eth_rx_preempt_tlast;
  logic [PORTS-1:0]                eth_rx_preempt_tuser;
  logic [PORTS-1:0]                eth_rx_preempt_tvalid;
  logic [PORTS-1:0]                eth_rx_preempt_tready;
  logic [PORTS-1:0]                eth_hold_request;

  logic [31:0]                     host_in_tdata;
  logic [3:0]                      host_in_tkeep;
  logic                            host_in_tlast;
  logic                            host_in_tvalid;
  logic                            host_in_tready;
  logic [31:0]                     host_out_tdata;
  logic [3:0]                      host_out_tkeep;
  logic                            host_out_tlast;
  logic                            host_out_tvalid;
  logic                            host_out_tready;

  logic                            apb_psel;
  logic                            apb_penable;
  logic                            apb_pwrite;
  logic [15:0]                     apb_paddr;
  logic [31:0]                     apb_pwdata;
  logic [3:0]                      apb_pstrb;
  logic [2:0]                      apb_pprot;
  logic [31:0]                     apb_prdata;
  logic                            apb_pready;
  logic                            apb_pslverr;

  logic [31:0]                     time_ns;
  logic                            pulse_out;
  logic                            irq;

  kgw_top u_dut (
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
    .can_tx_abort_request(can_tx_abort_request),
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
    .eth_hold_request(eth_hold_request),
    .host_in_tdata(host_in_tdata),
    .host_in_tkeep(host_in_tkeep),
    .host_in_tlast(host_in_tlast),
    .host_in_tvalid(host_in_tvalid),
    .host_in_tready(host_in_tready),
    .host_out_tdata(host_out_tdata),
    .host_out_tkeep(host_out_tkeep),
    .host_out_tlast(host_out_tlast),
    .host_out_tvalid(host_out_tvalid),
    .host_out_tready(host_out_tready),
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
    .time_ns(time_ns),
    .pulse_out(pulse_out),
    .irq(irq)
  );

  can_bus_harness #(
    .NUM_CAN(CHANNELS)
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

  eth_harness #(
    .NUM_PORTS(PORTS)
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

  // Test state
  string          test_name;
  int unsigned    seed = 1;
  string          outdir;
  longint         watchdog_clocks = 2_000_000;
  int             tb_errors;
  kgw_time_track  time_track = new();
  kgw_scoreboard  sb;
  host_bfm        host;
  bit             checking;
  ref_calendar    admin_calendar[PORTS];
  bit             capturing[PORTS];
  int             captured[PORTS];
  longint         ingress_off_from = -1;
  longint         ingress_off_to = -1;

  // Frames on the transmit interfaces and hold changes, per port
  kgw_tx_frame    tx_open[PORTS][2];
  kgw_tx_frame    tx_frames[PORTS][2][$];
  longint         hold_clock[PORTS][$];
  longint         hold_ns[PORTS][$];
  bit             hold_level[PORTS][$];
  logic [PORTS-1:0] hold_previous = '0;

  function automatic void error(string what);
    tb_errors++;
    $display("ERROR %s at %0t", what, $realtime);
  endfunction

  // Time, watchdog and pin monitors, in that order within each clock
  always @(posedge clk) begin
    if (rst_n !== 1'b1) time_track.restart();
    time_track.update(time_ns);
    if (time_track.clock > watchdog_clocks) begin
      $display("ERROR watchdog: test %s still running after %0d clocks", test_name, watchdog_clocks);
      $fatal(1, "watchdog");
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int lane = 0; lane < 2; lane++) monitor_lane(p, lane);
      if (rst_n && eth_hold_request[p] !== hold_previous[p]) begin
        hold_clock[p].push_back(time_track.clock);
        hold_ns[p].push_back(time_track.linear_ns);
        hold_level[p].push_back(eth_hold_request[p]);
      end
      hold_previous[p] = rst_n ? eth_hold_request[p] : 1'b0;
    end
  end

  function automatic void monitor_lane(int p, int lane);
    logic valid = lane ? eth_tx_preempt_tvalid[p] : eth_tx_express_tvalid[p];
    logic ready = lane ? eth_tx_preempt_tready[p] : eth_tx_express_tready[p];
    logic [31:0] data = lane ? eth_tx_preempt_tdata[p] : eth_tx_express_tdata[p];
    logic [3:0] keep = lane ? eth_tx_preempt_tkeep[p] : eth_tx_express_tkeep[p];
    logic last = lane ? eth_tx_preempt_tlast[p] : eth_tx_express_tlast[p];
    if (!rst_n) begin
      tx_open[p][lane] = null;
      return;
    end
    if (valid === 1'b1 && tx_open[p][lane] == null) begin
      tx_open[p][lane] = new();
      tx_open[p][lane].port = p;
      tx_open[p][lane].express = (lane == 0);
      tx_open[p][lane].offer_clock = time_track.clock;
      tx_open[p][lane].offer_ns = time_track.linear_ns;
    end
    if (valid === 1'b1 && ready === 1'b1) begin
      kgw_tx_frame frame = tx_open[p][lane];
      if (frame.first_clock == 0) frame.first_clock = time_track.clock;
      for (int j = 0; j < 4; j++) if (keep[j]) frame.data.push_back(data[8*j+:8]);
      if (last === 1'b1) begin
        frame.last_clock = time_track.clock;
        frame.last_ns = time_track.linear_ns;
        tx_frames[p][lane].push_back(frame);
        tx_open[p][lane] = null;
        if (checking && lane == 0 && sb != null) begin
          sb.express_frame(frame);
          if (capturing[p]) expect_capture(p);
        end
      end
    end
  endfunction

  // Fields that tshark must decode from each captured container, as the model predicts them
  function automatic void expect_capture(int p);
    frame_fields fields = new();
    ref_container want = sb.last_model[p];
    fields.frame = ++captured[p];
    if (want != null) begin
      fields.vid = want.vid;
      fields.pcp = want.pcp;
      fields.rtag_sequence = want.sequence_number;
      fields.ethertype = ETHERTYPE_CONTAINER;
    end
    u_eth.port[p].expect_fields(fields);
  endfunction

  task automatic start_capture(int p);
    void'($system($sformatf("mkdir -p %s", outdir)));
    if (!u_eth.port[p].start_capture(outdir)) error($sformatf("cannot write the capture of port %0d", p));
    capturing[p] = 1'b1;
    captured[p] = 0;
  endtask

  task automatic finish_capture(int p);
    // Let the last frame leave the wire before the capture closes
    wait_ns(15000);
    if (u_eth.port[p].finish_capture() != 0) error($sformatf("tshark check of port %0d failed", p));
    capturing[p] = 1'b0;
  endtask

  // Plusargs
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("seed=%d", seed));
    // Give each seed its own folder, because the seeds of one test run side by side
    if (!$value$plusargs("outdir=%s", outdir)) outdir = $sformatf("build/sim/top/out/%s_%0d", test_name, seed);
  end

  // CAN frame from the bus model in the model's terms
  function automatic ref_frame model_frame(can_frame frame);
    ref_frame result = new();
    result.channel = frame.channel;
    result.id = frame.id;
    result.ide = frame.ide;
    result.fdf = frame.fdf;
    result.brs = frame.brs;
    result.esi = frame.esi;
    result.dlc = frame.dlc;
    result.data = frame.data;
    result.timestamp = frame.timestamp;
    result.serial = frame.serial;
    result.handover_ns = time_track.extend(frame.handover_block_ns);
    result.handover_clock = time_track.clock;

    // The intake stamp is taken at the header beat, and linear time runs with simulation time
    result.intake_ns = result.handover_ns - longint'(frame.handover_ns - frame.header_taken_ns);
    return result;
  endfunction

  // Pass every frame the block took to the scoreboard
  task automatic watch_channel(int channel);
    can_frame frame;
    forever begin
      u_can.bus[channel].controller.handed_mailbox.get(frame);
      if (frame.cut_by_reset || !checking) continue;
      begin
        ref_frame model = model_frame(frame);

        // A frame whose header beat comes while its channel is disabled is ignored by the block
        if (model.intake_ns >= ingress_off_from && model.intake_ns <= ingress_off_to) continue;
        sb.can_accepted(model);
      end
    end
  endtask

  // Build the outside models and the scoreboard
  task automatic build_environment();
    #1;
    u_can.build(seed);
    u_eth.build();
    u_host.build();
    host = u_host.host;
    sb = new(time_track);
    for (int c = 0; c < CHANNELS; c++) begin
      u_can.bus[c].controller.handed_mailbox = new();
      u_can.bus[c].keep_log = 1'b0;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      automatic int channel = c;
      fork
        watch_channel(channel);
      join_none
    end
  endtask

  // Register access
  task automatic reg_write(bit [15:0] window, int offset, bit [31:0] value);
    host.write_ok(window + 16'(offset * 4), value);
  endtask

  task automatic reg_read(bit [15:0] window, int offset, output bit [31:0] value);
    host.read_ok(window + 16'(offset * 4), value);
  endtask

  // Register and expect a refusal
  task automatic reg_write_refused(bit [15:0] window, int offset, bit [31:0] value);
    bit slverr;
    host.write(window + 16'(offset * 4), value, slverr);
    if (slverr) host.slverr_count--;
    else error($sformatf("write of 0x%08h to 0x%04h was not refused", value, window + 16'(offset * 4)));
  endtask

  // Global registers (byte offsets)
  localparam bit [15:0] GLOBAL_STATUS = 16'h008;
  localparam bit [15:0] GLOBAL_TABLE_SELECT = 16'h040;
  localparam bit [15:0] GLOBAL_TABLE_INDEX = 16'h044;
  localparam bit [15:0] GLOBAL_TABLE_DATA0 = 16'h048;
  localparam bit [15:0] GLOBAL_TABLE_COMMAND = 16'h058;
  localparam bit [15:0] GLOBAL_COMMIT = 16'h060;
  localparam bit [15:0] GLOBAL_COMMIT_STATUS = 16'h064;
  localparam int TABLE_READ = 1;
  localparam int TABLE_STAGE = 2;
  localparam int TABLE_DIRECT = 3;
  localparam int STAGE_DEPTH = 16;

  int staged;

  // Calendars and gate lists are written directly, every other table through the stage and a commit
  function automatic bit direct_table(int table_id);
    return table_id == TABLE_CALENDAR[0] || table_id == TABLE_CALENDAR[1] || table_id == TABLE_GATE_LIST[0]
           || table_id == TABLE_GATE_LIST[1];
  endfunction

  task automatic table_write(int table_id, int index, bit [127:0] entry);
    bit slverr;
    if (!direct_table(table_id) && staged == STAGE_DEPTH) table_commit();
    host.write_ok(GLOBAL_TABLE_SELECT, 32'(table_id));
    host.write_ok(GLOBAL_TABLE_INDEX, 32'(index));
    for (int word = 0; word < 4; word++) host.write_ok(GLOBAL_TABLE_DATA0 + 16'(4 * word), entry[32*word+:32]);
    host.write(GLOBAL_TABLE_COMMAND, direct_table(table_id) ? TABLE_DIRECT : TABLE_STAGE, slverr);
    if (slverr) begin
      host.slverr_count--;
      error($sformatf("table %0d index %0d write refused", table_id, index));
    end else if (!direct_table(table_id)) begin
      staged++;
    end
  endtask

  task automatic table_read(int table_id, int index, output bit [127:0] entry);
    bit [31:0] word_value;
    host.write_ok(GLOBAL_TABLE_SELECT, 32'(table_id));
    host.write_ok(GLOBAL_TABLE_INDEX, 32'(index));
    host.write_ok(GLOBAL_TABLE_COMMAND, TABLE_READ);
    for (int word = 0; word < 4; word++) begin
      host.read_ok(GLOBAL_TABLE_DATA0 + 16'(4 * word), word_value);
      entry[32*word+:32] = word_value;
    end
  endtask

  task automatic table_commit();
    bit [31:0] status;
    host.write_ok(GLOBAL_COMMIT, 32'h1);
    for (int poll = 0; poll < 1000; poll++) begin
      host.read_ok(GLOBAL_COMMIT_STATUS, status);
      if (!status[0]) break;
    end
    if (status[0]) error("commit still busy after 1000 polls");
    if (status[2]) error($sformatf("commit refused %0d staged writes", status[12:8]));
    staged = 0;
  endtask

  // Statistics counters
  localparam int STAT_SET_STREAM = 0;
  localparam int STAT_SET_CHANNEL = 1;
  localparam int STAT_SET_PORT = 2;
  localparam int STAT_FRAMES_IN = 32;
  localparam int STAT_FRAMES_OUT = 33;
  localparam int STAT_CONTAINERS = 45;
  localparam int STAT_EMPTY_CONTAINERS = 46;

  task automatic read_counter(int set, int index, int counter, output bit [31:0] value, input bit clear = 1'b0);
    reg_write(WINDOW_STATS, 0, {16'h0, 2'(set), 8'(index), 6'(counter)});
    reg_read(WINDOW_STATS, clear ? 2 : 1, value);
  endtask

  task automatic reset_block(int clocks = 20);
    rst_n = 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_init();
    bit ok;
    host.wait_init_done(ok, 4000);
    if (!ok) error("init sweep did not finish");
    staged = 0;
  endtask

  // Packer configuration, in the block and in the model
  task automatic set_source_mac(int port, bit [47:0] mac);
    reg_write(WINDOW_PACKER, PACKER_SOURCE_MAC_LOW[port], mac[31:0]);
    reg_write(WINDOW_PACKER, PACKER_SOURCE_MAC_HIGH[port], {16'h0, mac[47:32]});
    sb.packer.source_mac[port] = mac;
  endtask

  task automatic set_quantum(int channel, int bytes);
    reg_write(WINDOW_PACKER, PACKER_QUANTUM_0 + channel, 32'(bytes));
    sb.packer.quantum[channel] = bytes;
  endtask

  task automatic set_stream(int stream, ref_stream entry);
    table_write(TABLE_PACKER_STREAM, stream, entry.entry());
    sb.packer.streams[stream] = entry;
  endtask

  function automatic ref_stream make_stream(int stream, bit [1:0] port_mask, int tc = 7);
    ref_stream entry = new();
    entry.destination = 48'h02_4B_47_00_00_00 | 48'(stream);
    entry.vid = 12'(100 + stream);
    entry.pcp = 3'(tc);
    entry.port_mask = port_mask;
    entry.tc = 3'(tc);
    return entry;
  endfunction

  // Calendar of one port into its admin bank

  // Calendar entries go to the admin bank, indexed by entry number 0 to 511
  task automatic set_calendar(int port, longint offsets[$], int streams[$]);
    for (int i = 0; i < offsets.size(); i++) begin
      bit [127:0] entry = '0;
      entry[31:0] = 32'(offsets[i]);
      entry[39:32] = 8'(streams[i]);
      table_write(TABLE_CALENDAR[port], i, entry);
    end
    reg_write(WINDOW_PACKER, PACKER_CALENDAR_ADMIN_LENGTH[port], 32'(offsets.size()));
    admin_calendar[port] = new();
    admin_calendar[port].offset = offsets;
    admin_calendar[port].stream = streams;
  endtask

  // Write the gate list and cycle of one port, arm the change and return the adjusted base time
  task automatic set_schedule(int port, ref_gate_entry entries[$], longint cycle_time, longint base_time,
                              longint lead, longint hold_advance, longint release_advance, output longint adjusted);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    int bank;
    ref_schedule schedule;
    reg_read(WINDOW_EGRESS[port], EGRESS_STATUS, status);
    bank = status[5];
    foreach (entries[i]) table_write(TABLE_GATE_LIST[port], bank * 256 + i, entries[i].entry());
    reg_write(WINDOW_EGRESS[port], EGRESS_ENTRY_COUNT_0 + bank, 32'(entries.size()));
    reg_write(WINDOW_EGRESS[port], EGRESS_CYCLE_TIME, 32'(cycle_time));
    reg_write(WINDOW_EGRESS[port], EGRESS_BASE_TIME_LOW, base_time[31:0]);
    reg_write(WINDOW_EGRESS[port], EGRESS_BASE_TIME_HIGH, base_time[63:32]);
    reg_write(WINDOW_EGRESS[port], EGRESS_HOLD_ADVANCE, 32'(hold_advance));
    reg_write(WINDOW_EGRESS[port], EGRESS_RELEASE_ADVANCE, 32'(release_advance));
    reg_write(WINDOW_EGRESS[port], EGRESS_PACKING_LEAD, 32'(lead));
    reg_write(WINDOW_EGRESS[port], EGRESS_BYTE_TIME, 32'(sb.byte_time));
    reg_write(WINDOW_EGRESS[port], EGRESS_CONFIG_CHANGE, 32'h1);

    // Wait for the arming to finish, then read the adjusted base time
    repeat (100) @(posedge clk);
    reg_read(WINDOW_EGRESS[port], EGRESS_NEXT_BASE_LOW, low);
    reg_read(WINDOW_EGRESS[port], EGRESS_NEXT_BASE_HIGH, high);
    adjusted = longint'({high, low});
    $display("tb: port %0d schedule of %0d entries armed, cycle %0d ns, base %0d ns adjusted to %0d ns", port,
             entries.size(), cycle_time, base_time, adjusted);

    schedule = new();
    schedule.entries = entries;
    schedule.cycle_time = cycle_time;
    schedule.base_time = adjusted;
    schedule.hold_advance = hold_advance;
    schedule.release_advance = release_advance;
    if (admin_calendar[port] == null) admin_calendar[port] = new();
    admin_calendar[port].cycle_time = cycle_time;
    admin_calendar[port].base_time = adjusted;
    admin_calendar[port].lead = lead;
    sb.lead_ns = lead;
    sb.add_epoch(port, admin_calendar[port], schedule);
    admin_calendar[port] = null;
  endtask

  function automatic ref_gate_entry gate(longint interval, bit [7:0] gates, gate_operation_e operation = GATE_SET);
    ref_gate_entry entry = new();
    entry.interval = interval;
    entry.gates = gates;
    entry.operation = operation;
    return entry;
  endfunction

  // CAN ingress rules, in the block and in the model
  int exact_used[int];

  function automatic ref_action stream_action(int stream, bit [5:0] forward_mask = '0, int policer = -1);
    ref_action action = new();
    action.stream_valid = (stream >= 0);
    action.stream = stream;
    action.forward_mask = forward_mask;
    action.policer = (policer < 0) ? 0 : policer;
    action.drop = 1'b0;
    return action;
  endfunction

  // Rule entry of the CAN ingress tables
  function automatic bit [127:0] rule_entry(int channel, bit ide, bit [28:0] id, bit valid, ref_action action);
    bit [127:0] entry = '0;
    entry[28:0] = ide ? id : {18'b0, id[10:0]};
    entry[29] = ide;
    entry[32:30] = 3'(channel);
    entry[63] = valid;
    entry[104] = action.stream_valid;
    entry[110:105] = 6'((action.policer < 0) ? 0 : action.policer);
    entry[119:112] = 8'(action.stream);
    entry[125:120] = action.forward_mask;
    return entry;
  endfunction

  // Place an exact rule in the first way whose slot this test has not used
  task automatic add_exact_rule(int channel, bit ide, bit [28:0] id, ref_action action);
    for (int way = 0; way < 4; way++) begin
      int index = can_exact_index(way, channel, ide, id);
      if (exact_used.exists(index)) continue;
      exact_used[index] = 1;
      table_write(TABLE_CAN_EXACT, index, rule_entry(channel, ide, id, 1'b1, action));
      sb.classifier.add_exact(channel, ide, id, action);
      return;
    end
    error($sformatf("no free way for the exact rule of channel %0d ID 0x%0h", channel, id));
  endtask

  task automatic add_masked_rule(int index, int channel, bit ide, bit [28:0] id, bit [32:0] mask, ref_action action);
    bit [127:0] entry = rule_entry(channel, ide, id, 1'b1, action);
    entry[92:64] = mask[28:0];
    entry[93] = mask[29];
    entry[96:94] = mask[32:30];
    table_write(TABLE_CAN_MASKED, index, entry);
    sb.classifier.add_masked(index, channel, ide, id, mask, action);
  endtask

  task automatic set_channel_default(int channel, ref_action action);
    table_write(TABLE_CAN_DEFAULT, channel, rule_entry(0, 1'b0, '0, 1'b0, action));
    sb.classifier.set_default(channel, action);
  endtask

  // Policer profile in bytes per microsecond (16 fraction bits) and a burst in bytes
  task automatic set_policer(int profile, longint rate, longint burst);
    ref_policer_profile entry = new();
    entry.rate = rate;
    entry.burst = burst;
    table_write(TABLE_POLICER, profile, entry.entry());
    sb.classifier.profiles[profile] = entry;
  endtask

  // Masks over {channel, ide, id}
  function automatic bit [32:0] mask_any_channel(bit [28:0] id_mask);
    return {3'b000, 1'b1, id_mask};
  endfunction

  // Hand one frame to a channel's controller as if it came from the bus
  function automatic can_frame make_can_frame(int channel, bit [28:0] id, bit ide, bit fdf, bit [3:0] dlc);
    can_frame frame = new();
    frame.id = id;
    frame.ide = ide;
    frame.fdf = fdf;
    frame.brs = fdf;
    frame.dlc = dlc;
    frame.channel = channel;
    for (int k = 0; k < frame.length(); k++) frame.data.push_back(byte'($urandom));
    frame.timestamp = time_ns;
    return frame;
  endfunction

  // Hand a frame over so that its last beat is taken at last_ns. The channel's beats go without gaps from
  // then on, and a beat is taken at the second edge after the call, 6 ns on.
  task automatic hand_over_at(can_frame frame, longint last_ns, output can_frame handed);
    int beats = 1 + (frame.length() + 3) / 4;
    u_can.vif[frame.channel].rx_gap_percent = 0;
    while (time_track.linear_ns < last_ns - 6 - 3 * (beats - 1)) @(negedge clk);
    frame.timestamp = time_ns;
    u_can.bus[frame.channel].controller.on_receive(frame);
    handed = u_can.bus[frame.channel].controller.handed[$];
  endtask

  // Container time of the stream's container that carries a frame, or -1 when none does
  function automatic longint carried_at(int stream, can_frame frame);
    foreach (sb.slots[key]) begin
      kgw_slot_record slot = sb.slots[key];
      if (slot.stream != stream || slot.seen == 2'b00) continue;
      foreach (slot.selection.taken[r]) begin
        ref_frame taken = slot.selection.taken[r];
        if (taken.channel == frame.channel && taken.id == frame.id && taken.timestamp == frame.timestamp) begin
          return slot.container_time;
        end
      end
    end
    return -1;
  endfunction

  // Frames placed against the eligibility edge of a slot (its container time less the packing lead), with the
  // container each must go in
  can_frame placed_frames[$];
  int       placed_streams[$];
  longint   placed_edges[$];
  longint   placed_targets[$];
  longint   placed_expected[$];

  task automatic place_frame(int stream, int channel, bit [28:0] id, bit fdf, bit [3:0] dlc, longint edge_ns,
                             longint offset_ns, longint expected);
    can_frame handed;
    hand_over_at(make_can_frame(channel, id, 1'b0, fdf, dlc), edge_ns + offset_ns, handed);
    placed_frames.push_back(handed);
    placed_streams.push_back(stream);
    placed_edges.push_back(edge_ns);
    placed_targets.push_back(edge_ns + offset_ns);
    placed_expected.push_back(expected);
  endtask

  // Check each placed frame's last beat and container
  function automatic void check_placed(string test);
    foreach (placed_frames[i]) begin
      can_frame frame = placed_frames[i];
      longint last_ns = time_track.extend(frame.handover_block_ns);
      longint carried = carried_at(placed_streams[i], frame);
      $display("%s: stream %0d channel %0d %s, last beat %0d ns from the edge at %0d ns, container %0d ns, expected %0d ns",
               test, placed_streams[i], frame.channel, frame.describe(), last_ns - placed_edges[i], placed_edges[i],
               carried, placed_expected[i]);
      if (last_ns < placed_targets[i] || last_ns > placed_targets[i] + 100) begin
        error($sformatf("%s: frame %0d last beat at %0d ns, placed for %0d ns", test, i, last_ns, placed_targets[i]));
      end
      if (carried != placed_expected[i]) begin
        error($sformatf("%s: frame %0d of stream %0d in the container of %0d ns, expected %0d ns", test, i,
                        placed_streams[i], carried, placed_expected[i]));
      end
    end
  endfunction

  task automatic wait_ns(longint ns);
    longint deadline = time_track.linear_ns + ns;
    while (time_track.linear_ns < deadline) @(posedge clk);
  endtask

  task automatic wait_until_ns(longint deadline);
    while (time_track.linear_ns < deadline) @(posedge clk);
  endtask

  // Check the hold request against the schedule. Each change must come in the second clock after
  // the first clock whose time reached its event, and no other change may come.
  task automatic check_hold(int port, longint from_ns, longint to_ns);
    longint times[$];
    bit levels[$];
    int observed = 0;
    int matched = 0;
    sb.hold_changes(port, from_ns, to_ns, times, levels);
    foreach (hold_ns[port][i]) begin
      longint seen_ns = hold_ns[port][i];
      bit found = 1'b0;
      if (seen_ns < from_ns || seen_ns >= to_ns) continue;
      observed++;
      foreach (times[j]) begin
        if (levels[j] == hold_level[port][i] && seen_ns - 2 * 3 >= times[j] && seen_ns - 3 * 3 < times[j]) begin
          found = 1'b1;
          matched++;
          break;
        end
      end
      if (!found) error($sformatf("port %0d hold_request went %0d at %0d ns, when no event was due", port,
                                  hold_level[port][i], seen_ns));
    end
    foreach (times[j]) begin
      bit found = 1'b0;
      if (times[j] + 9 >= to_ns) continue;
      foreach (hold_ns[port][i]) begin
        if (hold_level[port][i] == levels[j] && hold_ns[port][i] - 6 >= times[j] && hold_ns[port][i] - 9 < times[j]) begin
          found = 1'b1;
        end
      end
      if (!found) error($sformatf("port %0d hold_request did not go %0d for the event at %0d ns", port, levels[j],
                                  times[j]));
    end
    $display("tb: port %0d hold_request: %0d changes expected, %0d seen, %0d on time", port, times.size(), observed,
             matched);
  endtask

  // Drop counters of every channel and stream against the model
  task automatic check_counters(int streams[$]);
    int reasons[$] = '{DROP_NO_RULE, DROP_MALFORMED, DROP_POLICED, DROP_NO_BUFFER, DROP_CONGESTED, DROP_EXPIRED};
    bit [31:0] value;

    // Settle the containers that time steps took out of their wait, once every copy in flight has ended
    sb.resolve_stale(-1, "", time_track.clock - 5000);
    for (int c = 0; c < CHANNELS; c++) begin
      foreach (reasons[r]) begin
        read_counter(STAT_SET_CHANNEL, c, reasons[r], value);
        if (value != sb.counters.channel_count(c, reasons[r])) begin
          error($sformatf("channel %0d drop counter %0d is %0d, model %0d", c, reasons[r], value,
                          sb.counters.channel_count(c, reasons[r])));
        end
      end
      read_counter(STAT_SET_CHANNEL, c, STAT_FRAMES_IN, value);
      if (value != sb.frames_in[c]) error($sformatf("channel %0d frames in is %0d, model %0d", c, value, sb.frames_in[c]));
    end
    foreach (streams[i]) begin
      for (int r = DROP_POLICED; r <= DROP_EXPIRED; r++) begin
        read_counter(STAT_SET_STREAM, streams[i], r, value);
        if (value != sb.counters.stream_count(streams[i], r)) begin
          error($sformatf("stream %0d drop counter %0d is %0d, model %0d", streams[i], r, value,
                          sb.counters.stream_count(streams[i], r)));
        end
      end
      // Containers of slots that fired before the read but are not on the wire yet may be counted already
      begin
        int pending;
        int built = sb.containers_built[streams[i]];
        int empty = sb.empty_built[streams[i]];
        read_counter(STAT_SET_STREAM, streams[i], STAT_CONTAINERS, value);
        pending = sb.slots_pending(streams[i], time_track.linear_ns);
        if (value < built || value > built + pending) begin
          error($sformatf("stream %0d containers counter is %0d, model %0d with %0d slots in flight", streams[i],
                          value, built, pending));
        end
        read_counter(STAT_SET_STREAM, streams[i], STAT_EMPTY_CONTAINERS, value);
        pending = sb.slots_pending(streams[i], time_track.linear_ns);
        if (value < empty || value > empty + pending) begin
          error($sformatf("stream %0d empty containers counter is %0d, model %0d with %0d slots in flight",
                          streams[i], value, empty, pending));
        end
      end
    end

    for (int p = 0; p < PORTS; p++) begin
      read_counter(STAT_SET_PORT, p, DROP_TIME_STEP, value);
      if (value != sb.counters.port_count(p, DROP_TIME_STEP)) begin
        error($sformatf("port %0d time step drop counter is %0d, model %0d", p, value,
                        sb.counters.port_count(p, DROP_TIME_STEP)));
      end
    end
    $display("tb: drop and container counters compared for %0d channels, %0d streams and %0d ports", CHANNELS,
             streams.size(), PORTS);
  endtask

  // Frames of the listed streams still queued long after their handover
  task automatic check_nothing_left(int streams[$], longint older_than_ns);
    foreach (streams[i]) begin
      int left = sb.overdue(streams[i], time_track.linear_ns - older_than_ns);
      if (left > 0) error($sformatf("stream %0d: %0d frames handed over more than %0d ns ago were never packed",
                                    streams[i], left, older_than_ns));
    end
  endtask

  // State of the transmit path, for the log
  task automatic show_state(string label);
    bit [31:0] packer_status;
    bit [31:0] operating[PORTS];
    bit [31:0] egress_status[PORTS];
    bit [31:0] containers;
    reg_read(WINDOW_PACKER, PACKER_STATUS, packer_status);
    for (int p = 0; p < PORTS; p++) begin
      reg_read(WINDOW_PACKER, PACKER_CALENDAR_OPERATING_LENGTH[p], operating[p]);
      reg_read(WINDOW_EGRESS[p], EGRESS_STATUS, egress_status[p]);
    end
    $display("tb: %s: packer status 0x%0h, calendar lengths %0d and %0d, egress status 0x%0h and 0x%0h", label,
             packer_status, operating[0], operating[1], egress_status[0], egress_status[1]);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!sb.listed[s]) continue;
      read_counter(STAT_SET_STREAM, s, STAT_CONTAINERS, containers);
      $display("tb: %s: stream %0d has built %0d containers", label, s, containers);
    end
  endtask

  // End of every test
  task automatic finish();
    int total = tb_errors + (sb != null ? sb.errors : 0) + (host != null ? host.slverr_count : 0);
    for (int p = 0; p < PORTS; p++) total += u_eth.vif[p].protocol_errors;
    for (int c = 0; c < CHANNELS; c++) total += u_can.vif[c].protocol_errors;
    total += model_faults();
    if (sb != null) sb.summary();
    $display("tb: %0d clocks simulated", time_track.clock);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    $display("ERROR test %s failed with %0d errors", test_name, total);
    $fatal(1, "test failed");
  endtask

  `include "tests/model_check.sv"
  `include "tests/smoke.sv"
  `include "tests/replication.sv"
  `include "tests/slot_lead.sv"
  `include "tests/built_early.sv"
  `include "tests/packing.sv"
  `include "tests/shared_window.sv"
  `include "tests/isolation.sv"
  `include "tests/latency_bound.sv"
  `include "tests/reset_traffic.sv"
  `include "tests/gate_swap.sv"
  `include "tests/sched_checks.sv"
  `include "tests/hold_advance.sv"
  `include "tests/swap_phases.sv"
  `include "tests/swap_close.sv"
  `include "tests/time_backward.sv"
  `include "tests/time_forward.sv"
  `include "tests/time_back_cycle.sv"
  `include "tests/time_forward_armed.sv"
  `include "tests/live_change.sv"
  `include "tests/oversize.sv"
  `include "tests/oversize_window.sv"
  `include "tests/host_sched.sv"
  `include "tests/strict_order_stalled.sv"
  `include "tests/drr_order_stalled.sv"
  `include "tests/restart_before_base.sv"
  `include "tests/hold_after_restart.sv"
  `include "tests/hold_first_entry.sv"
  `include "tests/queued_steps.sv"
  `include "tests/step_containers.sv"
  `include "tests/hold_early_restart.sv"
  `include "tests/local_forward.sv"
  `include "tests/egress_store_full.sv"
  `include "tests/babble_forward.sv"
  `include "tests/aging.sv"
  `include "tests/drr_shares.sv"
  `include "tests/queue_race.sv"
  `include "tests/slots_512.sv"
  `include "tests/replicated_once.sv"
  `include "tests/reservation_change.sv"
  `include "rx_env.sv"
  `include "tests/rx_path.sv"
  `include "tests/malformed.sv"
  `include "tests/frer_links.sv"
  `include "tests/frer_drop_order.sv"
  `include "tests/can_egress_order.sv"
  `include "tests/can_due_first.sv"
  `include "tests/time_step.sv"
  `include "tests/rx_reset.sv"
  `include "tests/can_backlog_order.sv"
  `include "tests/time_step_fanout.sv"
  `include "tests/can_egress_acceptance.sv"
  `include "tests/can_late_launch.sv"
  `include "tests/can_babble_backlog.sv"
  `include "tests/can_same_id_mix.sv"
  `include "tests/can_backlog_abort.sv"
  `include "tests/can_backlog_limit_max.sv"
  `include "tests/can_early_behind_large.sv"
  `include "tests/can_eight_lists.sv"
  `include "tests/can_ninth_launch.sv"
  `include "egress_env.sv"
  `include "tests/can_launch_times_255.sv"
  `include "tests/can_keys_255.sv"
  `include "tests/can_giveback_chain.sv"
  `include "tests/can_equal_launches.sv"
  `include "tests/can_steady_latency.sv"
  `include "tests/can_backlog_reset.sv"
  `include "host_env.sv"
  `include "tests/host_bulk.sv"
  `include "tests/packing_bulk.sv"
  `include "tests/host_rx.sv"
  `include "tests/ptp_timestamps.sv"
  `include "tests/host_oversize_reports.sv"
  `include "tests/host_stall.sv"
  `include "tests/host_reset.sv"
  `include "tests/commit_pause.sv"
  `include "tests/latency_commit.sv"
  `include "tests/irq_sources.sv"
  `include "tests/gate_paths.sv"
  `include "tests/isolation_intake.sv"
  `include "tests/isolation_commit_wait.sv"
  `include "tests/time_step_pair.sv"

  // Faults that the models count as they run, whichever test checks the rest
  function automatic int model_faults();
    int total = u_host.u_if.apb_timeouts;
    for (int p = 0; p < PORTS; p++) begin
      if (u_eth.port[p] != null) total += u_eth.port[p].reassembly_errors;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      can_controller controller = (u_can.bus[c] != null) ? u_can.bus[c].controller : null;
      if (controller == null) continue;
      if (controller.rx_overflows != 0) begin
        $display("ERROR can_bus %0d: %0d frames lost in the controller's receive FIFO", c, controller.rx_overflows);
      end
      total += controller.rx_overflows + controller.malformed_from_block;
    end

    // Fold the receive model in when the test ended without its wrap-up
    if (rx != null && rx_active) begin
      if (rx.errors + rx.ambiguous != 0) begin
        $display("ERROR receive model: %0d errors and %0d open outcomes at the end of the test", rx.errors,
                 rx.ambiguous);
      end
      total += rx.errors + rx.ambiguous;
    end
    return total;
  endfunction

  // Cases of the design review, gathered from the scoreboard, the models and the tests
  int review_counts[1:27] = '{default: 0};
  int review_now[1:27];
  bit [27:1] review_rose = '0;

  // Flag for one clock each count that rose, because a cover point that compares a count with its value of
  // the clock before races with the monitors that raise it and is never reached
  always @(posedge clk) begin
    review_now = review_counts;
    if (sb != null) begin
      review_now[1] = sb.review_replicated_pair;
      review_now[2] = sb.review_offset_zero_on_time;
      review_now[7] = sb.review_fits_before_swap_close;
      review_now[8] = sb.review_early_slot_after_past_base;
      review_now[12] = sb.review_shared_window_offer;
      review_now[18] = sb.review_class_flows_after_oversize;
      review_now[20] = sb.review_built_in_earlier_window;
    end
    review_now[11] = review_reservation_below_usage;
    review_now[17] = review_forward_beside_blocked;
    if (rx != null) begin
      review_now[4] = rx.review_other_link_passed;
      review_now[6] = rx.review_local_on_arrival;
      review_now[15] = rx.review_long_container_sent;
      review_now[19] = rx.review_duplicate_after_step;
      review_now[21] = rx.review_given_back;
      review_now[23] = rx.review_limit_drop_beside_delivery;
      review_now[24] = rx.review_same_id_held;
      review_now[25] = rx.review_give_back_while_held;
      review_now[26] = rx.review_launch_kept_over_step;
      review_now[27] = rx.review_due_over_queue;
    end
    foreach (review_now[k]) review_rose[k] = review_now[k] != review_counts[k];
    review_counts = review_now;
  end

  review_cover u_review_cover (
    .clk(clk),
    .rst_n(rst_n),
    .rose(review_rose)
  );

  // Each test runs in an initial block of its own, so the simulator compiles each as its own function
  bit environment_ready;
  bit test_started;

  initial begin
    build_environment();
    $display("tb: test %s, seed %0d", test_name, seed);
    environment_ready = 1'b1;
    #1;
    if (!test_started) begin
      error($sformatf("no test named %s", test_name));
      finish();
    end
  end

`define KGW_TEST(NAME) \
  initial begin \
    wait (environment_ready); \
    if (test_name == `"NAME`") begin \
      test_started = 1'b1; \
      test_``NAME(); \
      finish(); \
    end \
  end

  `KGW_TEST(model_check)
  `KGW_TEST(smoke)
  `KGW_TEST(first_calendar)
  `KGW_TEST(replication)
  `KGW_TEST(slot_lead)
  `KGW_TEST(built_early)
  `KGW_TEST(packing)
  `KGW_TEST(shared_window)
  `KGW_TEST(isolation)
  `KGW_TEST(latency_bound)
  `KGW_TEST(reset_traffic)
  `KGW_TEST(gate_swap)
  `KGW_TEST(hold_advance)
  `KGW_TEST(swap_phases)
  `KGW_TEST(swap_close)
  `KGW_TEST(time_backward)
  `KGW_TEST(time_forward)
  `KGW_TEST(time_back_cycle)
  `KGW_TEST(time_forward_armed)
  `KGW_TEST(live_change)
  `KGW_TEST(oversize)
  `KGW_TEST(oversize_window)
  `KGW_TEST(preempt_bulk)
  `KGW_TEST(swap_held)
  `KGW_TEST(dwrr_shares)
  `KGW_TEST(strict_order_stalled)
  `KGW_TEST(drr_order_stalled)
  `KGW_TEST(restart_before_base)
  `KGW_TEST(hold_after_restart)
  `KGW_TEST(hold_first_entry)
  `KGW_TEST(step_back_queued)
  `KGW_TEST(set_ahead_queued)
  `KGW_TEST(step_ahead_queued)
  `KGW_TEST(step_phase_kept)
  `KGW_TEST(step_lead_lowered)
  `KGW_TEST(step_wrap_restart)
  `KGW_TEST(hold_early_restart)
  `KGW_TEST(local_forward)
  `KGW_TEST(egress_store_full)
  `KGW_TEST(babble_forward)
  `KGW_TEST(aging)
  `KGW_TEST(drr_shares)
  `KGW_TEST(queue_race)
  `KGW_TEST(slots_512)
  `KGW_TEST(replicated_once)
  `KGW_TEST(reservation_change)
  `KGW_TEST(rx_path)
  `KGW_TEST(malformed)
  `KGW_TEST(frer_links)
  `KGW_TEST(frer_drop_order)
  `KGW_TEST(frer_gate_meter)
  `KGW_TEST(can_egress_order)
  `KGW_TEST(can_due_first)
  `KGW_TEST(time_step)
  `KGW_TEST(time_step_fanout)
  `KGW_TEST(can_backlog_order)
  `KGW_TEST(can_egress_acceptance)
  `KGW_TEST(can_late_launch)
  `KGW_TEST(can_babble_backlog)
  `KGW_TEST(can_same_id_mix)
  `KGW_TEST(can_backlog_abort)
  `KGW_TEST(can_backlog_limit_max)
  `KGW_TEST(can_early_behind_large)
  `KGW_TEST(can_eight_lists)
  `KGW_TEST(can_ninth_launch)
  `KGW_TEST(can_launch_times_255)
  `KGW_TEST(can_keys_255)
  `KGW_TEST(can_giveback_chain)
  `KGW_TEST(can_equal_launches)
  `KGW_TEST(can_steady_latency)
  `KGW_TEST(can_backlog_reset)
  `KGW_TEST(rx_reset)
  `KGW_TEST(host_bulk)
  `KGW_TEST(packing_bulk)
  `KGW_TEST(host_rx)
  `KGW_TEST(ptp_timestamps)
  `KGW_TEST(host_oversize_reports)
  `KGW_TEST(host_stall)
  `KGW_TEST(host_reset)
  `KGW_TEST(commit_pause)
  `KGW_TEST(latency_commit)
  `KGW_TEST(irq_sources)
  `KGW_TEST(gate_paths)
  `KGW_TEST(isolation_intake)
  `KGW_TEST(isolation_commit_wait)
  `KGW_TEST(time_step_pair)

`undef KGW_TEST

endmodule
