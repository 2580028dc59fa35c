// Khondalite-GW top

module kgw_top
  import kgw_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  // CAN receive handover
  input  logic [NUM_CAN-1:0]                   can_rx_valid,
  output logic [NUM_CAN-1:0]                   can_rx_ready,
  input  logic [NUM_CAN-1:0]                   can_rx_first,
  input  logic [NUM_CAN-1:0]                   can_rx_last,
  input  logic [NUM_CAN-1:0][31:0]             can_rx_data,
  input  logic [NUM_CAN-1:0][CAN_ID_W-1:0]     can_rx_id,
  input  logic [NUM_CAN-1:0]                   can_rx_ide,
  input  logic [NUM_CAN-1:0]                   can_rx_fdf,
  input  logic [NUM_CAN-1:0]                   can_rx_brs,
  input  logic [NUM_CAN-1:0]                   can_rx_esi,
  input  logic [NUM_CAN-1:0][DLC_W-1:0]        can_rx_dlc,
  input  logic [NUM_CAN-1:0][31:0]             can_rx_timestamp,

  // CAN transmit handover
  output logic [NUM_CAN-1:0]                   can_tx_valid,
  input  logic [NUM_CAN-1:0]                   can_tx_ready,
  output logic [NUM_CAN-1:0]                   can_tx_first,
  output logic [NUM_CAN-1:0]                   can_tx_last,
  output logic [NUM_CAN-1:0][31:0]             can_tx_data,
  output logic [NUM_CAN-1:0][CAN_ID_W-1:0]     can_tx_id,
  output logic [NUM_CAN-1:0]                   can_tx_ide,
  output logic [NUM_CAN-1:0]                   can_tx_fdf,
  output logic [NUM_CAN-1:0]                   can_tx_brs,
  output logic [NUM_CAN-1:0]                   can_tx_esi,
  output logic [NUM_CAN-1:0][DLC_W-1:0]        can_tx_dlc,
  output logic [NUM_CAN-1:0][TX_TAG_W-1:0]     can_tx_tag,
  input  logic [NUM_CAN-1:0]                   can_tx_status_valid,
  input  logic [NUM_CAN-1:0][TX_TAG_W-1:0]     can_tx_status_tag,
  input  logic [NUM_CAN-1:0]                   can_tx_status_done,
  output logic [NUM_CAN-1:0]                   can_tx_abort_request,

  // Ethernet express transmit
  output logic [NUM_PORTS-1:0][31:0]           eth_tx_express_tdata,
  output logic [NUM_PORTS-1:0][3:0]            eth_tx_express_tkeep,
  output logic [NUM_PORTS-1:0]                 eth_tx_express_tlast,
  output logic [NUM_PORTS-1:0]                 eth_tx_express_tvalid,
  input  logic [NUM_PORTS-1:0]                 eth_tx_express_tready,

  // Ethernet preemptable transmit
  output logic [NUM_PORTS-1:0][31:0]           eth_tx_preempt_tdata,
  output logic [NUM_PORTS-1:0][3:0]            eth_tx_preempt_tkeep,
  output logic [NUM_PORTS-1:0]                 eth_tx_preempt_tlast,
  output logic [NUM_PORTS-1:0]                 eth_tx_preempt_tvalid,
  input  logic [NUM_PORTS-1:0]                 eth_tx_preempt_tready,

  // Ethernet express receive
  input  logic [NUM_PORTS-1:0][31:0]           eth_rx_express_tdata,
  input  logic [NUM_PORTS-1:0][3:0]            eth_rx_express_tkeep,
  input  logic [NUM_PORTS-1:0]                 eth_rx_express_tlast,
  input  logic [NUM_PORTS-1:0]                 eth_rx_express_tuser,
  input  logic [NUM_PORTS-1:0]                 eth_rx_express_tvalid,
  output logic [NUM_PORTS-1:0]                 eth_rx_express_tready,

  // Ethernet preemptable receive
  input  logic [NUM_PORTS-1:0][31:0]           eth_rx_preempt_tdata,
  input  logic [NUM_PORTS-1:0][3:0]            eth_rx_preempt_tkeep,
  input  logic [NUM_PORTS-1:0]                 eth_rx_preempt_tlast,
  input  logic [NUM_PORTS-1:0]                 eth_rx_preempt_tuser,
  input  logic [NUM_PORTS-1:0]                 eth_rx_preempt_tvalid,
  output logic [NUM_PORTS-1:0]                 eth_rx_preempt_tready,

  // MAC merge hold request
  output logic [NUM_PORTS-1:0]                 eth_hold_request,

  // Host stream into the block
  input  logic [31:0]                          host_in_tdata,
  input  logic [3:0]                           host_in_tkeep,
  input  logic                                 host_in_tlast,
  input  logic                                 host_in_tvalid,
  output logic                                 host_in_tready,

  // Host stream out of the block
  output logic [31:0]                          host_out_tdata,
  output logic [3:0]                           host_out_tkeep,
  output logic                                 host_out_tlast,
  output logic                                 host_out_tvalid,
  input  logic                                 host_out_tready,

  // APB4 registers
  input  logic                                 apb_psel,
  input  logic                                 apb_penable,
  input  logic                                 apb_pwrite,
  input  logic [15:0]                          apb_paddr,
  input  logic [31:0]                          apb_pwdata,
  input  logic [3:0]                           apb_pstrb,
  input  logic [2:0]                           apb_pprot,
  output logic [31:0]                          apb_prdata,
  output logic                                 apb_pready,
  output logic                                 apb_pslverr,

  // Time and pulse outputs, interrupt
  output logic [31:0]                          time_ns,
  output logic                                 pulse_out,
  output logic                                 irq
);

  localparam int unsigned NUM_WINDOWS = 14;
  localparam int unsigned NUM_TABLE_UNITS = 9;
  localparam int unsigned NUM_REPORTERS = 10;
  localparam int unsigned NUM_BUF_CLIENTS = 10;
  localparam int unsigned NUM_IRQ = 16;

  // Interrupt status bits of the unit events
  localparam int unsigned IRQ_TIME_STEP = 0;
  localparam int unsigned IRQ_CAN_POLICED = 1;
  localparam int unsigned IRQ_BUFFER_REFUSED = 2;
  localparam int unsigned IRQ_RECORD_EXPIRED = 3;
  localparam int unsigned IRQ_FRER_TIMEOUT = 4;
  localparam int unsigned IRQ_FRER_ROGUE = 5;
  localparam int unsigned IRQ_METER_RED = 6;
  localparam int unsigned IRQ_HOST_FRAME_DROP = 7;
  localparam int unsigned IRQ_OVERSIZE = 8;
  localparam int unsigned IRQ_CONTAINER_DISCARD = 9;
  localparam int unsigned IRQ_CAN_LATE = 10;
  localparam int unsigned IRQ_CAN_STALE_STATUS = 11;
  localparam int unsigned IRQ_CAN_QUEUE_FULL = 12;
  localparam int unsigned IRQ_TIMESTAMP_REPORT = 13;
  localparam int unsigned IRQ_TIMESTAMP_LOST = 14;
  localparam int unsigned IRQ_HOST_IN_DROP = 15;

  // Register windows
  localparam int unsigned WINDOW_TIME_BASE = 1;
  localparam int unsigned WINDOW_CAN_INGRESS = 2;
  localparam int unsigned WINDOW_BUF_MGR = 3;
  localparam int unsigned WINDOW_PACKER = 4;
  localparam int unsigned WINDOW_FRER = 5;
  localparam int unsigned WINDOW_EGRESS_SCHED_A = 6;
  localparam int unsigned WINDOW_ETH_INGRESS_A = 8;
  localparam int unsigned WINDOW_UNPACKER = 10;
  localparam int unsigned WINDOW_CAN_EGRESS = 11;
  localparam int unsigned WINDOW_STATS = 12;
  localparam int unsigned WINDOW_HOST_PORT = 13;

  // Table units
  localparam int unsigned TABLE_CAN_INGRESS = 0;
  localparam int unsigned TABLE_BUF_MGR = 1;
  localparam int unsigned TABLE_PACKER = 2;
  localparam int unsigned TABLE_FRER = 3;
  localparam int unsigned TABLE_ETH_INGRESS_A = 4;
  localparam int unsigned TABLE_UNPACKER = 6;
  localparam int unsigned TABLE_EGRESS_SCHED_A = 7;

  // Statistics reporters
  localparam int unsigned REPORTER_CAN_INGRESS = 0;
  localparam int unsigned REPORTER_PACKER = 1;
  localparam int unsigned REPORTER_FRER = 2;
  localparam int unsigned REPORTER_ETH_INGRESS_A = 3;
  localparam int unsigned REPORTER_UNPACKER = 5;
  localparam int unsigned REPORTER_CAN_EGRESS = 6;
  localparam int unsigned REPORTER_EGRESS_SCHED_A = 7;
  localparam int unsigned REPORTER_HOST_PORT = 9;

  // Buffer clients
  localparam int unsigned CLIENT_CAN_INGRESS = 0;
  localparam int unsigned CLIENT_ETH_INGRESS_A = 1;
  localparam int unsigned CLIENT_HOST_INGRESS = 3;
  localparam int unsigned CLIENT_PACKER = 4;
  localparam int unsigned CLIENT_UNPACKER = 5;
  localparam int unsigned CLIENT_CAN_EGRESS = 6;
  localparam int unsigned CLIENT_EGRESS_SCHED_A = 7;
  localparam int unsigned CLIENT_HOST_EGRESS = 9;

  // Host message header
  localparam int unsigned MESSAGE_TYPE_W = 4;
  localparam logic [MESSAGE_TYPE_W-1:0] MESSAGE_TIMESTAMP_REPORT = 4'd3;

  // Transmit timestamps, one per queue (express, preemptable)
  localparam int unsigned NUM_TX_QUEUES = 2;
  localparam int unsigned TIMESTAMP_TAG_W = 8;

  // Slots with no unit behind them
  localparam logic [NUM_WINDOWS-1:0] WINDOW_ABSENT = 14'b00_0000_0000_0001;
  localparam logic [NUM_TABLE_UNITS-1:0] TABLE_ABSENT = 9'b0_0000_0000;
  localparam logic [NUM_REPORTERS-1:0] REPORTER_ABSENT = 10'b00_0000_0000;
  localparam logic [NUM_BUF_CLIENTS-1:0] CLIENT_ABSENT = 10'b00_0000_0000;
  localparam logic [NUM_SOURCES-1:0] SOURCE_ABSENT = 6'b00_0000;
  localparam logic [NUM_SINKS-1:0] SINK_ABSENT = 6'b00_0000;

  // Unit boundaries
  kgw_csr_if csr_windows [NUM_WINDOWS] ();
  kgw_table_if table_units [NUM_TABLE_UNITS] ();
  kgw_stat_if reporters [NUM_REPORTERS] ();
  kgw_buf_if buf_clients [NUM_BUF_CLIENTS] ();
  kgw_fabric_src_if sources [NUM_SOURCES] ();
  kgw_fabric_sink_if sinks [NUM_SINKS] ();
  kgw_time_if time_bus ();
  kgw_cycle_if cycle [NUM_PORTS] ();
  kgw_frer_gen_if frer_generate ();
  kgw_frer_rec_if frer_contexts [NUM_RX_CONTEXTS] ();

  // Go operational once every unit is initialized
  logic init_time_base;
  logic init_can_ingress;
  logic init_buf_mgr;
  logic init_packer;
  logic init_frer;
  logic [NUM_PORTS-1:0] init_egress;
  logic init_stats;
  logic init_can_egress;
  logic [NUM_PORTS-1:0] init_eth_ingress;
  logic init_unpacker;
  logic init_host_port;
  logic operational;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operational <= 1'b0;
    end else begin
      operational <= init_time_base && init_can_ingress && init_buf_mgr && init_packer
          && init_frer && (&init_egress) && init_stats && init_can_egress
          && (&init_eth_ingress) && init_unpacker && init_host_port;
    end
  end

  // Interrupt sources
  logic [NUM_IRQ-1:0] irq_sources;
  logic [NUM_REPORTERS-1:0] reported;
  logic [NUM_REPORTERS-1:0][STAT_COUNTER_W-1:0] reported_counter;
  logic [NUM_BUF_CLIENTS-1:0] refused;
  logic [NUM_PORTS-1:0] meter_red;
  logic [NUM_PORTS-1:0] host_frame_drop;
  logic [NUM_PORTS-1:0] oversize;
  logic container_discard;
  logic frer_timeout_reset;
  logic report_lost;
  logic host_out_first;

  // Take accepted reports
  for (genvar index = 0; index < NUM_REPORTERS; index++) begin : g_reported
    assign reported[index] = reporters[index].valid && reporters[index].ready;
    assign reported_counter[index] = reporters[index].event_data.counter;
  end

  // Flag refused allocations
  for (genvar index = 0; index < NUM_BUF_CLIENTS; index++) begin : g_refused
    assign refused[index] = buf_clients[index].alloc_resp_valid && !buf_clients[index].alloc_resp_ok;
  end

  // Decode port events
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_events
    assign meter_red[port] = reported[REPORTER_ETH_INGRESS_A+port]
        && reported_counter[REPORTER_ETH_INGRESS_A+port] == STAT_COUNTER_W'(DROP_METER_RED);
    assign host_frame_drop[port] = reported[REPORTER_ETH_INGRESS_A+port]
        && reported_counter[REPORTER_ETH_INGRESS_A+port] == STAT_COUNTER_W'(DROP_CONGESTED);
    assign oversize[port] = reported[REPORTER_EGRESS_SCHED_A+port]
        && reported_counter[REPORTER_EGRESS_SCHED_A+port] == STAT_COUNTER_W'(DROP_OVERSIZE);
  end

  // Decode container discards
  always_comb begin
    unique case (reported_counter[REPORTER_UNPACKER])
      STAT_COUNTER_W'(DROP_BAD_VERSION),
      STAT_COUNTER_W'(DROP_BAD_LENGTH),
      STAT_COUNTER_W'(DROP_BAD_COUNT),
      STAT_COUNTER_W'(DROP_BAD_DLC),
      STAT_COUNTER_W'(DROP_TRUNCATED),
      STAT_COUNTER_W'(DROP_LAUNCH_RANGE): container_discard = reported[REPORTER_UNPACKER];
      default: container_discard = 1'b0;
    endcase
  end

  // Track host_out message headers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_out_first <= 1'b1;
    end else if (host_out_tvalid && host_out_tready) begin
      host_out_first <= host_out_tlast;
    end
  end

  // Map events to interrupt bits
  assign irq_sources[IRQ_TIME_STEP] = time_bus.step_valid;
  assign irq_sources[IRQ_CAN_POLICED] = reported[REPORTER_CAN_INGRESS]
      && reported_counter[REPORTER_CAN_INGRESS] == STAT_COUNTER_W'(DROP_POLICED);
  assign irq_sources[IRQ_BUFFER_REFUSED] = |refused;
  assign irq_sources[IRQ_RECORD_EXPIRED] = reported[REPORTER_PACKER]
      && reported_counter[REPORTER_PACKER] == STAT_COUNTER_W'(DROP_EXPIRED);
  assign irq_sources[IRQ_FRER_TIMEOUT] = frer_timeout_reset;
  assign irq_sources[IRQ_FRER_ROGUE] = reported[REPORTER_FRER]
      && reported_counter[REPORTER_FRER] == STAT_FRER_ROGUE;
  assign irq_sources[IRQ_METER_RED] = |meter_red;
  assign irq_sources[IRQ_HOST_FRAME_DROP] = |host_frame_drop;
  assign irq_sources[IRQ_OVERSIZE] = |oversize;
  assign irq_sources[IRQ_CONTAINER_DISCARD] = container_discard;
  assign irq_sources[IRQ_CAN_LATE] = reported[REPORTER_CAN_EGRESS]
      && reported_counter[REPORTER_CAN_EGRESS] == STAT_LATE;
  assign irq_sources[IRQ_CAN_STALE_STATUS] = reported[REPORTER_CAN_EGRESS]
      && reported_counter[REPORTER_CAN_EGRESS] == STAT_STALE_STATUS;
  assign irq_sources[IRQ_CAN_QUEUE_FULL] = reported[REPORTER_CAN_EGRESS]
      && reported_counter[REPORTER_CAN_EGRESS] == STAT_COUNTER_W'(DROP_TX_QUEUE_FULL);
  assign irq_sources[IRQ_TIMESTAMP_REPORT] = host_out_tvalid && host_out_tready && host_out_first
      && host_out_tdata[MESSAGE_TYPE_W-1:0] == MESSAGE_TIMESTAMP_REPORT;
  assign irq_sources[IRQ_TIMESTAMP_LOST] = report_lost;
  // Counters below STAT_FRAMES_IN are drop reasons, so any of them from the host port is a drop.
  assign irq_sources[IRQ_HOST_IN_DROP] = reported[REPORTER_HOST_PORT]
      && reported_counter[REPORTER_HOST_PORT] < STAT_COUNTER_W'(STAT_FRAMES_IN);

  // Registers and tables
  kgw_regs #(
    .NUM_WINDOWS(NUM_WINDOWS),
    .NUM_TABLE_UNITS(NUM_TABLE_UNITS),
    .NUM_IRQ(NUM_IRQ)
  ) u_regs (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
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
    .windows(csr_windows),
    .table_units(table_units),
    .irq_sources(irq_sources),
    .irq(irq)
  );

  // Time base
  kgw_time_base u_time_base (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_time_base),
    .csr(csr_windows[WINDOW_TIME_BASE]),
    .time_bus(time_bus),
    .time_ns(time_ns),
    .pulse_out(pulse_out)
  );

  // CAN ingress
  kgw_can_ingress u_can_ingress (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_can_ingress),
    .csr(csr_windows[WINDOW_CAN_INGRESS]),
    .tables(table_units[TABLE_CAN_INGRESS]),
    .stat(reporters[REPORTER_CAN_INGRESS]),
    .time_bus(time_bus),
    .fabric(sources[SRC_CAN_INGRESS]),
    .buffer(buf_clients[CLIENT_CAN_INGRESS]),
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

  // Buffer manager
  kgw_buf_mgr #(
    .NUM_CLIENTS(NUM_BUF_CLIENTS)
  ) u_buf_mgr (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_buf_mgr),
    .csr(csr_windows[WINDOW_BUF_MGR]),
    .tables(table_units[TABLE_BUF_MGR]),
    .clients(buf_clients)
  );

  // Cell fabric
  kgw_cell_fabric u_cell_fabric (
    .clk(clk),
    .rst_n(rst_n),
    .sources(sources),
    .sinks(sinks)
  );

  // Packer
  kgw_packer u_packer (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_packer),
    .csr(csr_windows[WINDOW_PACKER]),
    .tables(table_units[TABLE_PACKER]),
    .stat(reporters[REPORTER_PACKER]),
    .time_bus(time_bus),
    .fabric_in(sinks[SINK_PACKER]),
    .fabric_out(sources[SRC_PACKER]),
    .buffer(buf_clients[CLIENT_PACKER]),
    .cycle(cycle),
    .frer(frer_generate)
  );

  // FRER
  kgw_frer u_frer (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_frer),
    .csr(csr_windows[WINDOW_FRER]),
    .tables(table_units[TABLE_FRER]),
    .stat(reporters[REPORTER_FRER]),
    .time_bus(time_bus),
    .generate_port(frer_generate),
    .contexts(frer_contexts),
    .timeout_reset(frer_timeout_reset)
  );

  // Egress schedulers
  logic [NUM_PORTS-1:0][NUM_TC-1:0] gate_state;
  logic [NUM_PORTS-1:0][NUM_TX_QUEUES-1:0] timestamp_valid;
  logic [NUM_PORTS-1:0][NUM_TX_QUEUES-1:0][TIMESTAMP_TAG_W-1:0] timestamp_tag;
  logic [NUM_PORTS-1:0] timestamp_drop_valid;
  logic [NUM_PORTS-1:0][TIMESTAMP_TAG_W-1:0] timestamp_drop_tag;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    kgw_egress_sched #(
      .PORT(port)
    ) u_egress_sched (
      .clk(clk),
      .rst_n(rst_n),
      .operational(operational),
      .init_done(init_egress[port]),
      .csr(csr_windows[WINDOW_EGRESS_SCHED_A + port]),
      .tables(table_units[TABLE_EGRESS_SCHED_A + port]),
      .stat(reporters[REPORTER_EGRESS_SCHED_A + port]),
      .time_bus(time_bus),
      .fabric_in(sinks[SINK_ETH_EGRESS_A + port]),
      .buffer(buf_clients[CLIENT_EGRESS_SCHED_A + port]),
      .cycle(cycle[port]),
      .tx_express_tdata(eth_tx_express_tdata[port]),
      .tx_express_tkeep(eth_tx_express_tkeep[port]),
      .tx_express_tlast(eth_tx_express_tlast[port]),
      .tx_express_tvalid(eth_tx_express_tvalid[port]),
      .tx_express_tready(eth_tx_express_tready[port]),
      .tx_preempt_tdata(eth_tx_preempt_tdata[port]),
      .tx_preempt_tkeep(eth_tx_preempt_tkeep[port]),
      .tx_preempt_tlast(eth_tx_preempt_tlast[port]),
      .tx_preempt_tvalid(eth_tx_preempt_tvalid[port]),
      .tx_preempt_tready(eth_tx_preempt_tready[port]),
      .hold_request(eth_hold_request[port]),
      .gate_state(gate_state[port]),
      .timestamp_valid(timestamp_valid[port]),
      .timestamp_tag(timestamp_tag[port]),
      .timestamp_drop_valid(timestamp_drop_valid[port]),
      .timestamp_drop_tag(timestamp_drop_tag[port])
    );
  end

  // Ethernet ingress
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_eth_ingress
    kgw_eth_ingress #(
      .PORT(port)
    ) u_eth_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .operational(operational),
      .init_done(init_eth_ingress[port]),
      .csr(csr_windows[WINDOW_ETH_INGRESS_A + port]),
      .tables(table_units[TABLE_ETH_INGRESS_A + port]),
      .stat(reporters[REPORTER_ETH_INGRESS_A + port]),
      .time_bus(time_bus),
      .fabric(sources[SRC_ETH_INGRESS_A + port]),
      .buffer(buf_clients[CLIENT_ETH_INGRESS_A + port]),
      .frer_express(frer_contexts[2 * port]),
      .frer_preempt(frer_contexts[2 * port + 1]),
      .gate_state(gate_state[port]),
      .rx_express_tdata(eth_rx_express_tdata[port]),
      .rx_express_tkeep(eth_rx_express_tkeep[port]),
      .rx_express_tlast(eth_rx_express_tlast[port]),
      .rx_express_tuser(eth_rx_express_tuser[port]),
      .rx_express_tvalid(eth_rx_express_tvalid[port]),
      .rx_express_tready(eth_rx_express_tready[port]),
      .rx_preempt_tdata(eth_rx_preempt_tdata[port]),
      .rx_preempt_tkeep(eth_rx_preempt_tkeep[port]),
      .rx_preempt_tlast(eth_rx_preempt_tlast[port]),
      .rx_preempt_tuser(eth_rx_preempt_tuser[port]),
      .rx_preempt_tvalid(eth_rx_preempt_tvalid[port]),
      .rx_preempt_tready(eth_rx_preempt_tready[port])
    );
  end

  // Unpacker
  kgw_unpacker u_unpacker (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_unpacker),
    .csr(csr_windows[WINDOW_UNPACKER]),
    .tables(table_units[TABLE_UNPACKER]),
    .stat(reporters[REPORTER_UNPACKER]),
    .time_bus(time_bus),
    .fabric_in(sinks[SINK_UNPACKER]),
    .fabric_out(sources[SRC_UNPACKER]),
    .buffer(buf_clients[CLIENT_UNPACKER])
  );

  // CAN egress
  kgw_can_egress u_can_egress (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_can_egress),
    .csr(csr_windows[WINDOW_CAN_EGRESS]),
    .stat(reporters[REPORTER_CAN_EGRESS]),
    .time_bus(time_bus),
    .fabric_in(sinks[SINK_CAN_EGRESS]),
    .buffer(buf_clients[CLIENT_CAN_EGRESS]),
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

  // Statistics
  kgw_stats #(
    .NUM_REPORTERS(NUM_REPORTERS)
  ) u_stats (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_stats),
    .csr(csr_windows[WINDOW_STATS]),
    .reporters(reporters)
  );

  // Host port
  kgw_host_port u_host_port (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_host_port),
    .csr(csr_windows[WINDOW_HOST_PORT]),
    .stat(reporters[REPORTER_HOST_PORT]),
    .time_bus(time_bus),
    .fabric_out(sources[SRC_HOST_INGRESS]),
    .fabric_in(sinks[SINK_HOST_EGRESS]),
    .ingress_buffer(buf_clients[CLIENT_HOST_INGRESS]),
    .egress_buffer(buf_clients[CLIENT_HOST_EGRESS]),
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

  // Answer absent windows with an error
  for (genvar window = 0; window < NUM_WINDOWS; window++) begin : g_window_absent
    if (WINDOW_ABSENT[window]) begin : g_absent
      logic answer;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          answer <= 1'b0;
        end else begin
          answer <= csr_windows[window].req_valid && !answer;
        end
      end

      assign csr_windows[window].req_ready = !answer;
      assign csr_windows[window].resp_valid = answer;
      assign csr_windows[window].resp_error = 1'b1;
      assign csr_windows[window].resp_rdata = '0;
    end
  end

  // Refuse accesses to tables of absent units
  for (genvar unit = 0; unit < NUM_TABLE_UNITS; unit++) begin : g_table_absent
    if (TABLE_ABSENT[unit]) begin : g_absent
      logic answer;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          answer <= 1'b0;
        end else begin
          answer <= table_units[unit].req_valid && !answer;
        end
      end

      assign table_units[unit].req_ready = !answer;
      assign table_units[unit].resp_valid = answer;
      assign table_units[unit].resp_error = 1'b1;
      assign table_units[unit].resp_data = '0;
      assign table_units[unit].paused = table_units[unit].pause_request;
    end
  end

  // Quiet reporters, buffer clients and fabric ports of absent units
  for (genvar index = 0; index < NUM_REPORTERS; index++) begin : g_reporter_absent
    if (REPORTER_ABSENT[index]) begin : g_absent
      assign reporters[index].valid = 1'b0;
      assign reporters[index].event_data = '0;
    end
  end

  for (genvar index = 0; index < NUM_BUF_CLIENTS; index++) begin : g_client_absent
    if (CLIENT_ABSENT[index]) begin : g_absent
      assign buf_clients[index].alloc_valid = 1'b0;
      assign buf_clients[index].alloc_account = '0;
      assign buf_clients[index].write_valid = 1'b0;
      assign buf_clients[index].write_handle = '0;
      assign buf_clients[index].write_data = '0;
      assign buf_clients[index].read_valid = 1'b0;
      assign buf_clients[index].read_handle = '0;
      assign buf_clients[index].link_write_valid = 1'b0;
      assign buf_clients[index].link_write_handle = '0;
      assign buf_clients[index].link_write_next = '0;
      assign buf_clients[index].link_read_valid = 1'b0;
      assign buf_clients[index].link_read_handle = '0;
      assign buf_clients[index].free_valid = 1'b0;
      assign buf_clients[index].free_handle = '0;
    end
  end

  for (genvar index = 0; index < NUM_SOURCES; index++) begin : g_source_absent
    if (SOURCE_ABSENT[index]) begin : g_absent
      assign sources[index].valid = '0;
      assign sources[index].flit = '0;
    end
  end

  for (genvar index = 0; index < NUM_SINKS; index++) begin : g_sink_absent
    if (SINK_ABSENT[index]) begin : g_absent
      assign sinks[index].ready = '0;
    end
  end

endmodule
