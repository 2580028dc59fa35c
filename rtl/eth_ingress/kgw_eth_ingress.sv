// Ethernet ingress

module kgw_eth_ingress
  import kgw_pkg::*;
  import kgw_eth_ingress_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               operational,
  output logic               init_done,
  kgw_csr_if.unit            csr,
  kgw_table_if.unit          tables,
  kgw_stat_if.reporter       stat,
  kgw_time_if.sink           time_bus,
  kgw_fabric_src_if.producer fabric,
  kgw_buf_if.client          buffer,
  kgw_frer_rec_if.context_side frer_express,
  kgw_frer_rec_if.context_side frer_preempt,
  input  logic [NUM_TC-1:0]  gate_state,
  input  logic [31:0]        rx_express_tdata,
  input  logic [3:0]         rx_express_tkeep,
  input  logic               rx_express_tlast,
  input  logic               rx_express_tuser,
  input  logic               rx_express_tvalid,
  output logic               rx_express_tready,
  input  logic [31:0]        rx_preempt_tdata,
  input  logic [3:0]         rx_preempt_tkeep,
  input  logic               rx_preempt_tlast,
  input  logic               rx_preempt_tuser,
  input  logic               rx_preempt_tvalid,
  output logic               rx_preempt_tready
);

  localparam table_id_e ID_TABLE = (PORT == 0) ? TABLE_STREAM_ID_A : TABLE_STREAM_ID_B;
  localparam table_id_e FILTER_TABLE = (PORT == 0) ? TABLE_STREAM_FILTER_A : TABLE_STREAM_FILTER_B;
  localparam table_id_e METER_TABLE = (PORT == 0) ? TABLE_METER_A : TABLE_METER_B;

  localparam int TABLE_QUEUE_DEPTH = 2;
  localparam int WRITE_QUEUE_DEPTH = 2;

  typedef struct packed {
    logic                    write;
    logic                    meter;
    logic                    filter;
    logic [8:0]              index;
    logic [TABLE_DATA_W-1:0] data;
  } table_request_t;

  typedef struct packed {
    logic                 source;
    cell_t                handle;
    logic [CELL_BITS-1:0] data;
  } cell_write_t;

  // Init sweep
  logic [STREAM_W:0] sweep_count;
  logic sweep_valid;

  // Contexts
  logic [NUM_CONTEXTS-1:0][31:0] rx_tdata;
  logic [NUM_CONTEXTS-1:0][3:0] rx_tkeep;
  logic [NUM_CONTEXTS-1:0] rx_tlast;
  logic [NUM_CONTEXTS-1:0] rx_tuser;
  logic [NUM_CONTEXTS-1:0] rx_tvalid;
  logic [NUM_CONTEXTS-1:0] rx_tready;
  logic [NUM_CONTEXTS-1:0] synced;
  logic [NUM_CONTEXTS-1:0] lookup_valid;
  logic [NUM_CONTEXTS-1:0] lookup_ready;
  logic [NUM_CONTEXTS-1:0][63:0] lookup_key;
  logic [NUM_CONTEXTS-1:0] lookup_resp_valid;
  lookup_t lookup_resp;
  logic [NUM_CONTEXTS-1:0] alloc_valid;
  logic [NUM_CONTEXTS-1:0] alloc_ready;
  account_t [NUM_CONTEXTS-1:0] alloc_account;
  logic [NUM_CONTEXTS-1:0] write_valid;
  logic [NUM_CONTEXTS-1:0] write_ready;
  cell_t [NUM_CONTEXTS-1:0] write_handle;
  logic [NUM_CONTEXTS-1:0][CELL_BITS-1:0] write_data;
  logic [NUM_CONTEXTS-1:0] handle_read;
  logic [HANDLE_ADDR_W-1:0] handle_address;
  cell_t [NUM_CONTEXTS-1:0] handle_data;
  logic [NUM_CONTEXTS-1:0] slot_release;
  logic [NUM_CONTEXTS-1:0] frame_valid;
  logic [NUM_CONTEXTS-1:0] frame_ready;
  frame_end_t [NUM_CONTEXTS-1:0] frame;
  logic [NUM_CONTEXTS-1:0] in_flight;

  // Buffer arbitration
  logic alloc_owner;
  logic alloc_locked;
  logic alloc_pick;
  logic write_owner;
  logic write_locked;
  logic write_pick;
  logic write_offer;
  logic write_taken;
  cell_write_t write_in;
  cell_write_t write_head;
  logic [NUM_CONTEXTS-1:0][$clog2(WRITE_QUEUE_DEPTH+1)-1:0] writes_queued;

  // Shared stages
  logic lookup_busy;
  logic meter_busy;
  logic [NUM_STREAMS-1:0] sticky_closed;
  logic sticky_write;
  stream_t sticky_stream;
  logic sticky_value;
  logic meter_valid;
  logic meter_ready;
  logic meter_context;
  logic [7:0] meter_index;
  logic [FRAME_LEN_W-1:0] meter_length;
  logic meter_result_valid;
  logic meter_result_context;
  color_e meter_result_color;
  logic job_valid;
  logic job_ready;
  job_t job;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_level;
  logic [$clog2(HOST_LIST_CELLS+1)-1:0] host_cells_free;
  logic host_frame_free;
  logic event_valid;
  logic event_ready;
  stat_event_t event_data;
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_level;

  // Registers and tables
  logic unmatched_to_host;
  logic csr_answer;
  logic table_accept;
  logic table_push_ready;
  logic table_valid;
  logic table_pop;
  table_request_t table_in;
  table_request_t table_head;
  logic [$clog2(TABLE_QUEUE_DEPTH+1)-1:0] table_level;
  logic read_waiting;
  logic lookup_hold;
  logic lookup_table_ready;
  logic lookup_table_resp;
  logic [TABLE_DATA_W-1:0] lookup_table_data;
  logic meter_table_ready;
  logic meter_table_resp;
  logic [TABLE_DATA_W-1:0] meter_table_data;
  logic table_refused;

  // Clear the identification, filter and meter tables after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_count <= '0;
    end else if (sweep_valid) begin
      sweep_count <= sweep_count + 1'b1;
    end
  end

  assign sweep_valid = !sweep_count[STREAM_W];
  assign init_done = !sweep_valid;

  // Receive contexts
  assign rx_tdata = {rx_preempt_tdata, rx_express_tdata};
  assign rx_tkeep = {rx_preempt_tkeep, rx_express_tkeep};
  assign rx_tlast = {rx_preempt_tlast, rx_express_tlast};
  assign rx_tuser = {rx_preempt_tuser, rx_express_tuser};
  assign rx_tvalid = {rx_preempt_tvalid, rx_express_tvalid};
  assign rx_express_tready = rx_tready[CONTEXT_EXPRESS];
  assign rx_preempt_tready = rx_tready[CONTEXT_PREEMPT];

  for (genvar index = 0; index < NUM_CONTEXTS; index++) begin : g_context
    kgw_eth_ingress_rx u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .operational(operational),
      .linear_time(time_bus.linear_ns[TIME_W-1:0]),
      .ptp_seconds(time_bus.seconds),
      .ptp_nanos(time_bus.nanos),
      .gate_state(gate_state),
      .rx_tdata(rx_tdata[index]),
      .rx_tkeep(rx_tkeep[index]),
      .rx_tlast(rx_tlast[index]),
      .rx_tuser(rx_tuser[index]),
      .rx_tvalid(rx_tvalid[index]),
      .rx_tready(rx_tready[index]),
      .synced(synced[index]),
      .lookup_valid(lookup_valid[index]),
      .lookup_ready(lookup_ready[index]),
      .lookup_key(lookup_key[index]),
      .lookup_resp_valid(lookup_resp_valid[index]),
      .lookup_resp(lookup_resp),
      .alloc_valid(alloc_valid[index]),
      .alloc_ready(alloc_ready[index]),
      .alloc_account(alloc_account[index]),
      .alloc_resp_valid(buffer.alloc_resp_valid),
      .alloc_resp_ok(buffer.alloc_resp_ok),
      .alloc_resp_handle(buffer.alloc_resp_handle),
      .write_valid(write_valid[index]),
      .write_ready(write_ready[index]),
      .write_handle(write_handle[index]),
      .write_data(write_data[index]),
      .writes_queued(writes_queued[index] != '0),
      .handle_read(handle_read[index]),
      .handle_address(handle_address),
      .handle_data(handle_data[index]),
      .slot_release(slot_release[index]),
      .frame_valid(frame_valid[index]),
      .frame_ready(frame_ready[index]),
      .frame(frame[index])
    );
  end

  // Keep an offered allocation or write on one context until it is taken
  assign alloc_pick = alloc_locked ? alloc_owner : (alloc_valid == 2'b11) ? !alloc_owner : alloc_valid[1];
  assign write_pick = write_locked ? write_owner : (write_valid == 2'b11) ? !write_owner : write_valid[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_owner <= 1'b0;
      alloc_locked <= 1'b0;
      write_owner <= 1'b0;
      write_locked <= 1'b0;
    end else begin
      if (buffer.alloc_valid) begin
        alloc_owner <= alloc_pick;
        alloc_locked <= !buffer.alloc_ready;
      end
      if (write_offer) begin
        write_owner <= write_pick;
        write_locked <= !write_taken;
      end
    end
  end

  assign buffer.alloc_valid = alloc_valid[alloc_pick];
  assign buffer.alloc_account = alloc_account[alloc_pick];
  assign write_offer = write_valid[write_pick];
  assign write_in = '{source: write_pick, handle: write_handle[write_pick], data: write_data[write_pick]};
  assign buffer.read_valid = 1'b0;
  assign buffer.read_handle = '0;
  assign buffer.link_write_valid = 1'b0;
  assign buffer.link_write_handle = '0;
  assign buffer.link_write_next = '0;
  assign buffer.link_read_valid = 1'b0;
  assign buffer.link_read_handle = '0;

  always_comb begin
    alloc_ready = '0;
    write_ready = '0;
    alloc_ready[alloc_pick] = buffer.alloc_ready;
    write_ready[write_pick] = write_taken;
  end

  // Queue cell writes in flops before the buffer manager
  // The buffer manager arbitrates its clients in the clock of the request, so the context pick
  // in front of it made a path through the bank arbiters into the other clients.
  kgw_fifo #(
    .WIDTH($bits(cell_write_t)),
    .DEPTH(WRITE_QUEUE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_write_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(write_offer),
    .in_ready(write_taken),
    .in_data(write_in),
    .out_valid(buffer.write_valid),
    .out_ready(buffer.write_ready),
    .out_data(write_head),
    // Fill level counted per context below
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign buffer.write_handle = write_head.handle;
  assign buffer.write_data = write_head.data;

  // Count each context's queued writes, which hold back its frame ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_queued <= '0;
    end else begin
      for (int index = 0; index < NUM_CONTEXTS; index++) begin
        writes_queued[index] <= writes_queued[index]
            + ($clog2(WRITE_QUEUE_DEPTH + 1))'(write_offer && write_taken && write_pick == 1'(index))
            - ($clog2(WRITE_QUEUE_DEPTH + 1))'(buffer.write_valid && buffer.write_ready
                                               && write_head.source == 1'(index));
      end
    end
  end

  // Identification and filters
  kgw_eth_ingress_lookup u_lookup (
    .clk(clk),
    .rst_n(rst_n),
    .hold(lookup_hold),
    .busy(lookup_busy),
    .sweep_valid(sweep_valid),
    .sweep_index(sweep_count[STREAM_W-1:0]),
    .request_valid(lookup_valid),
    .request_ready(lookup_ready),
    .request_key(lookup_key),
    .response_valid(lookup_resp_valid),
    .response(lookup_resp),
    .table_valid(table_valid && !table_head.meter),
    .table_ready(lookup_table_ready),
    .table_filter(table_head.filter),
    .table_write(table_head.write),
    .table_index(table_head.index),
    .table_data(table_head.data),
    .table_resp_valid(lookup_table_resp),
    .table_resp_data(lookup_table_data),
    .sticky_closed(sticky_closed),
    .sticky_write(sticky_write),
    .sticky_stream(sticky_stream),
    .sticky_value(sticky_value)
  );

  // Flow meters
  kgw_eth_ingress_meter u_meter (
    .clk(clk),
    .rst_n(rst_n),
    .hold(lookup_hold),
    .busy(meter_busy),
    .now(time_bus.monotonic_ns),
    .sweep_valid(sweep_valid),
    .sweep_index(sweep_count[STREAM_W-1:0]),
    .frame_valid(meter_valid),
    .frame_ready(meter_ready),
    .frame_context(meter_context),
    .frame_meter(meter_index),
    .frame_length(meter_length),
    .result_valid(meter_result_valid),
    .result_context(meter_result_context),
    .result_color(meter_result_color),
    .table_valid(table_valid && table_head.meter),
    .table_ready(meter_table_ready),
    .table_write(table_head.write),
    .table_index(table_head.index[7:0]),
    .table_data(table_head.data),
    .table_resp_valid(meter_table_resp),
    .table_resp_data(meter_table_data)
  );

  // Verdicts
  kgw_eth_ingress_verdict #(
    .PORT(PORT)
  ) u_verdict (
    .clk(clk),
    .rst_n(rst_n),
    .unmatched_to_host(unmatched_to_host),
    .frame_valid(frame_valid),
    .frame_ready(frame_ready),
    .frame(frame),
    .meter_valid(meter_valid),
    .meter_ready(meter_ready),
    .meter_context(meter_context),
    .meter_index(meter_index),
    .meter_length(meter_length),
    .meter_result_valid(meter_result_valid),
    .meter_result_context(meter_result_context),
    .meter_result_color(meter_result_color),
    .sticky_write(sticky_write),
    .sticky_stream(sticky_stream),
    .sticky_value(sticky_value),
    .sticky_closed(sticky_closed),
    .frer_express(frer_express),
    .frer_preempt(frer_preempt),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .host_cells_free(host_cells_free),
    .host_frame_free(host_frame_free),
    .job(job),
    .event_valid(event_valid),
    .event_ready(event_ready),
    .event_data(event_data),
    .in_flight(in_flight)
  );

  // Sender and cell release
  kgw_eth_ingress_drain u_drain (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job(job),
    .job_level(job_level),
    .host_cells_free(host_cells_free),
    .host_frame_free(host_frame_free),
    .handle_read(handle_read),
    .handle_address(handle_address),
    .handle_data(handle_data),
    .slot_release(slot_release),
    .free_valid(buffer.free_valid),
    .free_ready(buffer.free_ready),
    .free_handle(buffer.free_handle),
    .fabric(fabric)
  );

  // Statistics events
  kgw_fifo #(
    .WIDTH($bits(stat_event_t)),
    .DEPTH(EVENT_DEPTH)
  ) u_events (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(event_valid),
    .in_ready(event_ready),
    .in_data(event_data),
    .out_valid(stat.valid),
    .out_ready(stat.ready),
    .out_data(stat.event_data),
    .count(event_level)
  );

  // Pause once no frame is left in the lookup or meter stages, and hold it for the whole commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tables.paused <= 1'b0;
    end else begin
      tables.paused <= tables.pause_request && (tables.paused || (!lookup_busy && !meter_busy));
    end
  end

  // Answer writes and refusals in the next clock, and apply the writes from a queue in order.
  // Lookups wait while the queue holds a request, so none that starts after an answer misses its write.
  assign lookup_hold = tables.pause_request || table_valid;
  assign tables.req_ready = operational && table_push_ready && !read_waiting;
  assign table_accept = tables.req_valid && tables.req_ready;

  always_comb begin
    table_refused = 1'b1;
    if (tables.req_table == ID_TABLE) begin
      table_refused = tables.req_index >= TABLE_INDEX_W'(ID_ENTRIES);
    end else if (tables.req_table == FILTER_TABLE) begin
      table_refused = tables.req_index >= TABLE_INDEX_W'(NUM_STREAMS)
                      || (tables.req_write && tables.req_data[FILTER_GATE_MODE_LSB+:2] == 2'd3);
    end else if (tables.req_table == METER_TABLE) begin
      table_refused = tables.req_index >= TABLE_INDEX_W'(NUM_STREAMS);
    end
  end

  assign table_in = '{
    write: tables.req_write,
    meter: tables.req_table == METER_TABLE,
    filter: tables.req_table == FILTER_TABLE,
    index: tables.req_index[8:0],
    data: tables.req_data
  };

  kgw_fifo #(
    .WIDTH($bits(table_request_t)),
    .DEPTH(TABLE_QUEUE_DEPTH)
  ) u_table_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(table_accept && !table_refused),
    .in_ready(table_push_ready),
    .in_data(table_in),
    .out_valid(table_valid),
    .out_ready(table_pop),
    .out_data(table_head),
    .count(table_level)
  );

  assign table_pop = table_head.meter ? meter_table_ready : lookup_table_ready;

  logic unused_table_level;
  assign unused_table_level = ^table_level;

  // Answer table requests, taking read data from the lookup or the meter one read at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_waiting <= 1'b0;
      tables.resp_valid <= 1'b0;
      tables.resp_error <= 1'b0;
      tables.resp_data <= '0;
    end else begin
      tables.resp_valid <= 1'b0;
      tables.resp_error <= 1'b0;
      tables.resp_data <= '0;
      if (table_accept && (table_refused || tables.req_write)) begin
        tables.resp_valid <= 1'b1;
        tables.resp_error <= table_refused;
      end else if (table_accept) begin
        read_waiting <= 1'b1;
      end
      if (lookup_table_resp || meter_table_resp) begin
        read_waiting <= 1'b0;
        tables.resp_valid <= 1'b1;
        tables.resp_data <= lookup_table_resp ? lookup_table_data : meter_table_data;
      end
    end
  end

  // Answer the register port
  assign csr.req_ready = !csr_answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_answer <= 1'b0;
      unmatched_to_host <= 1'b0;
      csr.resp_error <= 1'b0;
      csr.resp_rdata <= '0;
    end else begin
      csr_answer <= csr.req_valid && csr.req_ready;
      if (csr.req_valid && csr.req_ready) begin
        csr.resp_error <= 1'b0;
        csr.resp_rdata <= '0;
        unique case (csr.req_addr)
          REG_STATUS: begin
            csr.resp_error <= csr.req_write;
            csr.resp_rdata <= {12'd0, 4'(event_level), 7'd0, job_level, in_flight, synced, tables.paused, init_done};
          end
          REG_CONTROL: begin
            if (csr.req_write) begin
              unmatched_to_host <= csr.req_wdata[0];
            end
            csr.resp_rdata <= {31'd0, unmatched_to_host};
          end
          default: begin
            csr.resp_error <= 1'b1;
          end
        endcase
      end
    end
  end

  assign csr.resp_valid = csr_answer;

endmodule
