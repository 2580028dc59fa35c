// CAN egress

module kgw_can_egress
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  output logic init_done,
  kgw_csr_if.unit csr,
  kgw_stat_if.reporter stat,
  kgw_time_if.sink time_bus,
  kgw_fabric_sink_if.consumer fabric_in,
  kgw_buf_if.client buffer,
  output logic [NUM_CAN-1:0]               can_tx_valid,
  input  logic [NUM_CAN-1:0]               can_tx_ready,
  output logic [NUM_CAN-1:0]               can_tx_first,
  output logic [NUM_CAN-1:0]               can_tx_last,
  output logic [NUM_CAN-1:0][31:0]         can_tx_data,
  output logic [NUM_CAN-1:0][CAN_ID_W-1:0] can_tx_id,
  output logic [NUM_CAN-1:0]               can_tx_ide,
  output logic [NUM_CAN-1:0]               can_tx_fdf,
  output logic [NUM_CAN-1:0]               can_tx_brs,
  output logic [NUM_CAN-1:0]               can_tx_esi,
  output logic [NUM_CAN-1:0][DLC_W-1:0]    can_tx_dlc,
  output logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_tag,
  input  logic [NUM_CAN-1:0]               can_tx_status_valid,
  input  logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_status_tag,
  input  logic [NUM_CAN-1:0]               can_tx_status_done,
  output logic [NUM_CAN-1:0]               can_tx_abort_request
);

  localparam int unsigned EVENT_KINDS = 6;
  localparam int unsigned EVENT_INDEXES = 8;
  localparam int unsigned EVENT_SOURCES = EVENT_KINDS * EVENT_INDEXES;
  localparam int unsigned KIND_FRAME_OUT = 0;
  localparam int unsigned KIND_ABORT = 1;
  localparam int unsigned KIND_STALE = 2;
  localparam int unsigned KIND_LATE = 3;
  localparam int unsigned KIND_QUEUE_FULL = 4;
  localparam int unsigned KIND_BAD_CHANNEL = 5;
  localparam int unsigned PENDING_W = 8;
  localparam int unsigned FREE_SOURCES = NUM_CAN + 1;

  time_t now;
  time_t step_offset;
  assign now = time_bus.linear_ns[TIME_W-1:0];
  assign step_offset = time_bus.step_offset[TIME_W-1:0];

  // Init has no sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Registers
  logic [NUM_CAN-1:0] channel_enable_q;
  logic [NUM_CAN-1:0][HELD_W-1:0] backlog_cap_q;
  logic [31:0] late_count_q;

  // Intake assembly, one frame per virtual channel
  logic [NUM_VCS-1:0] assembly_complete_q;
  desc_can_egress_t [NUM_VCS-1:0] assembly_desc_q;
  logic [NUM_VCS-1:0][1:0] assembly_count_q;
  cell_t [NUM_VCS-1:0][FRAME_CELLS-1:0] assembly_cells_q;
  logic [NUM_VCS-1:0] assembly_take;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_assembly
    // The source endpoint is not needed once the packet is on this sink
    // verilator lint_off UNUSEDSIGNAL
    flit_t flit;
    // verilator lint_on UNUSEDSIGNAL
    assign flit = fabric_in.flit[vc];
    assign fabric_in.ready[vc] = operational && !assembly_complete_q[vc];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        assembly_complete_q[vc] <= 1'b0;
        assembly_count_q[vc] <= '0;
      end else if (fabric_in.valid[vc] && fabric_in.ready[vc]) begin
        if (flit.head) begin
          assembly_count_q[vc] <= 2'd1;
        end else if (assembly_count_q[vc] != 2'd3) begin
          assembly_count_q[vc] <= assembly_count_q[vc] + 2'd1;
        end
        assembly_complete_q[vc] <= flit.tail;
      end else if (assembly_take[vc]) begin
        assembly_complete_q[vc] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (fabric_in.valid[vc] && fabric_in.ready[vc]) begin
        if (flit.head) begin
          assembly_desc_q[vc] <= desc_can_egress_t'(flit.desc);
          assembly_cells_q[vc][0] <= flit.handle;
        end else if (assembly_count_q[vc] != 2'd3) begin
          assembly_cells_q[vc][assembly_count_q[vc]] <= flit.handle;
        end
      end else if (assembly_complete_q[vc] && time_bus.step_valid) begin
        assembly_desc_q[vc].launch_time <= assembly_desc_q[vc].launch_time + step_offset;
      end
    end
  end

  // Arrival stage
  logic arrival_valid_q;
  frame_t arrival_frame_q;
  can_ch_t arrival_channel_q;
  logic arrival_late_q;
  logic arrival_take;
  logic arrival_load;
  logic alternate_q;
  logic pick_vc;
  // Stream and record length are not needed to queue a frame
  // verilator lint_off UNUSEDSIGNAL
  desc_can_egress_t picked;
  // verilator lint_on UNUSEDSIGNAL

  assign pick_vc = assembly_complete_q[VC_BEST_EFFORT] && (!assembly_complete_q[VC_SCHEDULED] || alternate_q);
  assign picked = assembly_desc_q[pick_vc];

  // Hold the assembly in the clock of a time step, where only its register adds the step
  assign arrival_load = (!arrival_valid_q || arrival_take) && (|assembly_complete_q) && !time_bus.step_valid;
  assign assembly_take = arrival_load ? (NUM_VCS'(1) << pick_vc) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid_q <= 1'b0;
      alternate_q <= 1'b0;
    end else begin
      if (arrival_load) begin
        arrival_valid_q <= 1'b1;
        alternate_q <= !pick_vc;
      end else if (arrival_take) begin
        arrival_valid_q <= 1'b0;
      end
    end
  end

  // Stamp a local forward with the arrival time so it is due at once
  always_ff @(posedge clk) begin
    if (arrival_load) begin
      arrival_channel_q <= picked.channel;
      arrival_frame_q.header <= picked.header;
      arrival_frame_q.launch <= picked.local_forward ? now : picked.launch_time;
      arrival_frame_q.cell_count <= assembly_count_q[pick_vc];
      arrival_frame_q.cells <= assembly_cells_q[pick_vc];
      arrival_late_q <= !picked.local_forward && time_reached(now, picked.launch_time);
    end else if (time_bus.step_valid) begin
      arrival_frame_q.launch <= arrival_frame_q.launch + step_offset;
    end
  end

  // Channels
  logic [NUM_CAN-1:0] insert_valid;
  logic [NUM_CAN-1:0] insert_ready;
  logic [NUM_CAN-1:0][HELD_W-1:0] held_count;
  logic [NUM_CAN-1:0] release_valid;
  logic [NUM_CAN-1:0][1:0] release_count;
  cell_t [NUM_CAN-1:0][FRAME_CELLS-1:0] release_cells;
  logic [NUM_CAN-1:0] release_ready;
  logic [NUM_CAN-1:0] read_request_valid;
  cell_t [NUM_CAN-1:0] read_request_handle;
  logic [NUM_CAN-1:0][1:0] read_request_slot;
  logic [NUM_CAN-1:0] read_request_accept;
  logic [NUM_CAN-1:0] read_data_valid;
  logic [NUM_CAN-1:0] event_frame_out;
  logic [NUM_CAN-1:0] event_abort;
  logic [NUM_CAN-1:0] event_stale;
  logic [NUM_CAN-1:0][1:0] handover_state;
  logic [NUM_CAN-1:0][TX_TAG_W-1:0] next_tag;
  logic [1:0] read_slot_out;

  for (genvar c = 0; c < NUM_CAN; c++) begin : g_channel
    can_header_t header;

    kgw_can_egress_channel u_channel (
      .clk(clk),
      .rst_n(rst_n),
      .operational(operational),
      .enable(channel_enable_q[c]),
      .now(now),
      .step_valid(time_bus.step_valid),
      .step_offset(step_offset),
      .insert_valid(insert_valid[c]),
      .insert_frame(arrival_frame_q),
      .insert_ready(insert_ready[c]),
      .held_count(held_count[c]),
      .release_valid(release_valid[c]),
      .release_count(release_count[c]),
      .release_cells(release_cells[c]),
      .release_ready(release_ready[c]),
      .read_request_valid(read_request_valid[c]),
      .read_request_handle(read_request_handle[c]),
      .read_request_slot(read_request_slot[c]),
      .read_request_accept(read_request_accept[c]),
      .read_data_valid(read_data_valid[c]),
      .read_data_slot(read_slot_out),
      .read_data(buffer.read_resp_data),
      .tx_valid(can_tx_valid[c]),
      .tx_ready(can_tx_ready[c]),
      .tx_first(can_tx_first[c]),
      .tx_last(can_tx_last[c]),
      .tx_data(can_tx_data[c]),
      .tx_header(header),
      .tx_tag(can_tx_tag[c]),
      .tx_status_valid(can_tx_status_valid[c]),
      .tx_status_tag(can_tx_status_tag[c]),
      .tx_status_done(can_tx_status_done[c]),
      .tx_abort_request(can_tx_abort_request[c]),
      .event_frame_out(event_frame_out[c]),
      .event_abort(event_abort[c]),
      .event_stale(event_stale[c]),
      .handover_state(handover_state[c]),
      .next_tag(next_tag[c])
    );

    assign can_tx_id[c] = header.id;
    assign can_tx_ide[c] = header.ide;
    assign can_tx_fdf[c] = header.fdf;
    assign can_tx_brs[c] = header.brs;
    assign can_tx_esi[c] = header.esi;
    assign can_tx_dlc[c] = header.dlc;
  end

  // Statistics pending counts
  logic [EVENT_INDEXES-1:0][EVENT_KINDS-1:0][PENDING_W-1:0] pending_q;
  logic [EVENT_INDEXES-1:0][EVENT_KINDS-1:0] pending_add;
  logic [EVENT_SOURCES-1:0] pending_nonzero;
  logic [EVENT_SOURCES-1:0] stat_grant;
  logic [$clog2(EVENT_SOURCES)-1:0] stat_grant_index;
  logic stat_load;
  logic stat_valid_q;
  stat_event_t stat_data_q;

  // Arrival decision
  logic arrival_bad_channel;
  logic arrival_over_cap;
  logic arrival_drop;
  logic drop_valid_q;
  logic [1:0] drop_count_q;
  cell_t [FRAME_CELLS-1:0] drop_cells_q;
  logic drop_release_ready;
  logic [2:0] drop_kind_index;
  logic drop_event_room;
  logic late_event_room;

  assign arrival_bad_channel = arrival_channel_q >= can_ch_t'(NUM_CAN);
  assign arrival_over_cap = !arrival_bad_channel && (held_count[arrival_channel_q] >= backlog_cap_q[arrival_channel_q]);
  assign arrival_drop = arrival_bad_channel || arrival_over_cap;
  assign drop_kind_index = arrival_bad_channel ? 3'(KIND_BAD_CHANNEL) : 3'(KIND_QUEUE_FULL);
  assign drop_event_room = pending_q[arrival_channel_q][drop_kind_index] != '1;
  assign late_event_room = !arrival_late_q || (pending_q[arrival_channel_q][KIND_LATE] != '1);

  always_comb begin
    insert_valid = '0;
    arrival_take = 1'b0;
    if (arrival_valid_q && operational) begin
      if (arrival_drop) begin
        arrival_take = !drop_valid_q && drop_event_room;
      end else if (late_event_room) begin
        insert_valid[arrival_channel_q] = 1'b1;
        arrival_take = insert_ready[arrival_channel_q];
      end
    end
  end

  // Dropped frames go straight to the free engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
    end else if (arrival_take && arrival_drop) begin
      drop_valid_q <= 1'b1;
    end else if (drop_release_ready) begin
      drop_valid_q <= 1'b0;
    end
    if (arrival_take && arrival_drop) begin
      drop_count_q <= arrival_frame_q.cell_count;
      drop_cells_q <= arrival_frame_q.cells;
    end
  end

  // Late count register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_count_q <= '0;
    end else if (arrival_take && !arrival_drop && arrival_late_q && late_count_q != '1) begin
      late_count_q <= late_count_q + 32'd1;
    end
  end

  // Free engine
  logic [FREE_SOURCES-1:0] free_request;
  logic [FREE_SOURCES-1:0] free_grant;
  logic [$clog2(FREE_SOURCES)-1:0] free_grant_index;
  logic free_work_valid_q;
  logic [1:0] free_work_count_q;
  logic [1:0] free_work_index_q;
  cell_t [FRAME_CELLS-1:0] free_work_cells_q;
  logic free_load;

  assign free_request = {drop_valid_q, release_valid};
  assign free_load = !free_work_valid_q && (|free_request);
  assign release_ready = free_load ? free_grant[NUM_CAN-1:0] : '0;
  assign drop_release_ready = free_load && free_grant[NUM_CAN];

  kgw_rr_arb #(
    .N(FREE_SOURCES)
  ) u_free_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(free_request),
    .advance(free_load),
    .grant(free_grant),
    .grant_index(free_grant_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_work_valid_q <= 1'b0;
      free_work_index_q <= '0;
    end else if (free_load) begin
      free_work_valid_q <= (free_grant[NUM_CAN] ? drop_count_q : release_count[free_grant_index]) != 2'd0;
      free_work_index_q <= '0;
    end else if (free_work_valid_q && buffer.free_ready) begin
      if (free_work_index_q + 2'd1 == free_work_count_q) begin
        free_work_valid_q <= 1'b0;
      end
      free_work_index_q <= free_work_index_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (free_load) begin
      free_work_count_q <= free_grant[NUM_CAN] ? drop_count_q : release_count[free_grant_index];
      free_work_cells_q <= free_grant[NUM_CAN] ? drop_cells_q : release_cells[free_grant_index];
    end
  end

  assign buffer.free_valid = free_work_valid_q;
  assign buffer.free_handle = free_work_cells_q[free_work_index_q];

  // Cell reads with their fixed latency
  logic [NUM_CAN-1:0] read_grant;
  logic [$clog2(NUM_CAN)-1:0] read_grant_index;
  logic [2:0] flight_valid_q;
  logic [2:0][$clog2(NUM_CAN)-1:0] flight_channel_q;
  logic [2:0][1:0] flight_slot_q;

  kgw_rr_arb #(
    .N(NUM_CAN)
  ) u_read_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(read_request_valid),
    .advance(buffer.read_ready),
    .grant(read_grant),
    .grant_index(read_grant_index)
  );

  assign buffer.read_valid = |read_request_valid;
  assign buffer.read_handle = read_request_handle[read_grant_index];
  assign read_request_accept = buffer.read_ready ? read_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[1:0], buffer.read_valid && buffer.read_ready};
    end
    flight_channel_q <= {flight_channel_q[1:0], read_grant_index};
    flight_slot_q <= {flight_slot_q[1:0], read_request_slot[read_grant_index]};
  end

  assign read_slot_out = flight_slot_q[2];
  always_comb begin
    read_data_valid = '0;
    if (flight_valid_q[2] && buffer.read_resp_valid) begin
      read_data_valid[flight_channel_q[2]] = 1'b1;
    end
  end

  // Unused buffer operations
  assign buffer.alloc_valid = 1'b0;
  assign buffer.alloc_account = '0;
  assign buffer.write_valid = 1'b0;
  assign buffer.write_handle = '0;
  assign buffer.write_data = '0;
  assign buffer.link_write_valid = 1'b0;
  assign buffer.link_write_handle = '0;
  assign buffer.link_write_next = '0;
  assign buffer.link_read_valid = 1'b0;
  assign buffer.link_read_handle = '0;

  // Collect events
  always_comb begin
    pending_add = '0;
    for (int c = 0; c < NUM_CAN; c++) begin
      pending_add[c][KIND_FRAME_OUT] = event_frame_out[c];
      pending_add[c][KIND_ABORT] = event_abort[c];
      pending_add[c][KIND_STALE] = event_stale[c];
    end
    if (arrival_take && arrival_drop) begin
      pending_add[arrival_channel_q][drop_kind_index] = 1'b1;
    end
    if (arrival_take && !arrival_drop && arrival_late_q) begin
      pending_add[arrival_channel_q][KIND_LATE] = 1'b1;
    end
  end

  always_comb begin
    for (int index = 0; index < EVENT_INDEXES; index++) begin
      for (int kind = 0; kind < EVENT_KINDS; kind++) begin
        pending_nonzero[index * EVENT_KINDS + kind] = pending_q[index][kind] != '0;
      end
    end
  end

  assign stat_load = (!stat_valid_q || stat.ready) && (|pending_nonzero);

  kgw_rr_arb #(
    .N(EVENT_SOURCES)
  ) u_stat_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(pending_nonzero),
    .advance(stat_load),
    .grant(stat_grant),
    .grant_index(stat_grant_index)
  );

  // Saturate rather than wrap if the collector stalls for very long
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int index = 0; index < EVENT_INDEXES; index++) begin
        for (int kind = 0; kind < EVENT_KINDS; kind++) begin
          logic take;
          take = stat_load && stat_grant[index * EVENT_KINDS + kind];
          if (pending_add[index][kind] && !take && pending_q[index][kind] != '1) begin
            pending_q[index][kind] <= pending_q[index][kind] + 1'b1;
          end else if (!pending_add[index][kind] && take) begin
            pending_q[index][kind] <= pending_q[index][kind] - 1'b1;
          end
        end
      end
    end
  end

  function automatic logic [STAT_COUNTER_W-1:0] kind_counter(input int unsigned kind);
    unique case (kind)
      KIND_FRAME_OUT: return STAT_FRAMES_OUT;
      KIND_ABORT: return STAT_ABORTS;
      KIND_STALE: return STAT_STALE_STATUS;
      KIND_LATE: return STAT_LATE;
      KIND_QUEUE_FULL: return STAT_COUNTER_W'(DROP_TX_QUEUE_FULL);
      default: return STAT_COUNTER_W'(DROP_MALFORMED);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_valid_q <= 1'b0;
    end else if (stat_load) begin
      stat_valid_q <= 1'b1;
    end else if (stat.ready) begin
      stat_valid_q <= 1'b0;
    end
    if (stat_load) begin
      stat_data_q.set <= STAT_SET_CHANNEL;
      stat_data_q.index <= STREAM_W'(stat_grant_index / EVENT_KINDS);
      stat_data_q.counter <= kind_counter(32'(stat_grant_index % EVENT_KINDS));
    end
  end

  assign stat.valid = stat_valid_q;
  assign stat.event_data = stat_data_q;

  // Register access
  logic csr_resp_valid_q;
  logic csr_resp_error_q;
  logic [31:0] csr_resp_rdata_q;
  logic csr_take;
  logic [CSR_ADDR_W-1:0] csr_offset;

  assign csr.req_ready = operational && !csr_resp_valid_q;
  assign csr_take = csr.req_valid && csr.req_ready;
  assign csr_offset = csr.req_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_resp_valid_q <= 1'b0;
      csr_resp_error_q <= 1'b0;
      csr_resp_rdata_q <= '0;
      channel_enable_q <= '1;
      for (int c = 0; c < NUM_CAN; c++) begin
        backlog_cap_q[c] <= BACKLOG_CAP_RESET;
      end
    end else begin
      csr_resp_valid_q <= csr_take;
      if (csr_take) begin
        csr_resp_error_q <= 1'b0;
        csr_resp_rdata_q <= '0;
        if (csr_offset == REG_CONTROL) begin
          csr_resp_rdata_q <= 32'(channel_enable_q);
          if (csr.req_write) begin
            channel_enable_q <= csr.req_wdata[NUM_CAN-1:0];
          end
        end else if (csr_offset == REG_LATE_COUNT) begin
          csr_resp_rdata_q <= late_count_q;
          csr_resp_error_q <= csr.req_write;
        end else if (csr_offset >= REG_BACKLOG_CAP_BASE && csr_offset < REG_BACKLOG_CAP_BASE + CSR_ADDR_W'(NUM_CAN)) begin
          csr_resp_rdata_q <= 32'(backlog_cap_q[csr_offset[2:0]]);
          if (csr.req_write) begin
            if (csr.req_wdata == '0 || csr.req_wdata > 32'(STORE_DEPTH)) begin
              csr_resp_error_q <= 1'b1;
            end else begin
              backlog_cap_q[csr_offset[2:0]] <= csr.req_wdata[HELD_W-1:0];
            end
          end
        end else if (csr_offset >= REG_CHANNEL_STATUS_BASE && csr_offset < REG_CHANNEL_STATUS_BASE + CSR_ADDR_W'(NUM_CAN)) begin
          csr_resp_rdata_q <= {16'd0, next_tag[csr_offset[2:0]], can_tx_abort_request[csr_offset[2:0]], 1'b0,
                               handover_state[csr_offset[2:0]], 1'b0, held_count[csr_offset[2:0]]};
          csr_resp_error_q <= csr.req_write;
        end else begin
          csr_resp_error_q <= 1'b1;
        end
      end
    end
  end

  assign csr.resp_valid = csr_resp_valid_q;
  assign csr.resp_error = csr_resp_error_q;
  assign csr.resp_rdata = csr_resp_rdata_q;

endmodule
