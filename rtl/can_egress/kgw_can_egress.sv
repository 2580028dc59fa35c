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
  localparam int unsigned FREE_SOURCES = 2 * NUM_CAN + 1;

  time_t now;
  assign now = time_bus.monotonic_ns;

  // Look ahead by the give-back margin from registers
  // The count comes late from the time base, so the margin is added to the count of two clocks
  // before and three of its steps, which reaches the count of the next clock. The steps differ by
  // the fraction of the increment, so each takes a nanosecond more.
  time_t now_q;
  time_t now_before_q;
  time_t step_q;
  time_t now_near_q;

  always_ff @(posedge clk) begin
    now_q <= now;
    now_before_q <= now_q;
    step_q <= now_q - now_before_q;
    now_near_q <= now_q + step_q + (step_q << 1) + time_t'(GIVEBACK_MARGIN_NS + 3);
  end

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
  logic [NUM_CAN-1:0][BACKLOG_W-1:0] backlog_limit_q;
  logic [31:0] late_count_q;

  // Intake assembly, one frame per virtual channel
  logic [NUM_VCS-1:0] assembly_complete_q;
  desc_can_egress_t [NUM_VCS-1:0] assembly_desc_q;
  logic [NUM_VCS-1:0][1:0] assembly_count_q;
  cell_t [NUM_VCS-1:0][FRAME_CELLS-1:0] assembly_cells_q;
  logic [NUM_VCS-1:0] assembly_take;
  logic [NUM_VCS-1:0] tail_taken;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_assembly
    // The source endpoint is not needed once the packet is on this sink
    // verilator lint_off UNUSEDSIGNAL
    flit_t flit;
    // verilator lint_on UNUSEDSIGNAL
    assign flit = fabric_in.flit[vc];
    assign fabric_in.ready[vc] = operational && !assembly_complete_q[vc];
    assign tail_taken[vc] = fabric_in.valid[vc] && fabric_in.ready[vc] && flit.tail;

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
  logic best_effort_older_q;
  logic pick_vc;
  // Stream and record length are not needed to queue a frame
  // verilator lint_off UNUSEDSIGNAL
  desc_can_egress_t picked;
  // verilator lint_on UNUSEDSIGNAL

  // Take complete frames in the order of their tails, so frames of one ID from both VCs keep their order
  assign pick_vc = assembly_complete_q[VC_BEST_EFFORT] && (!assembly_complete_q[VC_SCHEDULED] || best_effort_older_q);
  assign picked = assembly_desc_q[pick_vc];

  assign arrival_load = (!arrival_valid_q || arrival_take) && (|assembly_complete_q);
  assign assembly_take = arrival_load ? (NUM_VCS'(1) << pick_vc) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_valid_q <= 1'b0;
      best_effort_older_q <= 1'b0;
    end else begin
      if (arrival_load) begin
        arrival_valid_q <= 1'b1;
      end else if (arrival_take) begin
        arrival_valid_q <= 1'b0;
      end
      if (tail_taken[VC_BEST_EFFORT] && !tail_taken[VC_SCHEDULED]) begin
        best_effort_older_q <= !(assembly_complete_q[VC_SCHEDULED] && !assembly_take[VC_SCHEDULED]);
      end else if (tail_taken[VC_SCHEDULED]) begin
        best_effort_older_q <= !tail_taken[VC_BEST_EFFORT] && assembly_complete_q[VC_BEST_EFFORT] && !assembly_take[VC_BEST_EFFORT];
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
    end
  end

  // Channels
  logic [NUM_CAN-1:0] arrive_valid;
  logic [NUM_CAN-1:0] arrive_ready;
  logic [NUM_CAN-1:0] drop_valid;
  logic [NUM_CAN-1:0][1:0] drop_count;
  cell_t [NUM_CAN-1:0][FRAME_CELLS-1:0] drop_cells;
  logic [NUM_CAN-1:0] drop_ready;
  logic [NUM_CAN-1:0] release_valid;
  logic [NUM_CAN-1:0][1:0] release_count;
  cell_t [NUM_CAN-1:0][FRAME_CELLS-1:0] release_cells;
  logic [NUM_CAN-1:0] release_ready;
  logic [NUM_CAN-1:0] payload_request_valid;
  cell_t [NUM_CAN-1:0] payload_request_handle;
  logic [NUM_CAN-1:0][1:0] payload_request_slot;
  logic [NUM_CAN-1:0] read_data_valid;
  logic [NUM_CAN-1:0] event_frame_out;
  logic [NUM_CAN-1:0] event_abort;
  logic [NUM_CAN-1:0] event_stale;
  logic [NUM_CAN-1:0] event_queue_full;
  logic [NUM_CAN-1:0][QUEUED_W-1:0] queued;
  logic [NUM_CAN-1:0][BACKLOG_W-1:0] backlog_count;
  logic [NUM_CAN-1:0][KEY_COUNT_W-1:0] key_count;
  logic [NUM_CAN-1:0][1:0] handover_state;
  logic [NUM_CAN-1:0][TX_TAG_W-1:0] next_tag;
  logic [1:0] read_slot_out;
  logic [NUM_CAN-1:0] read_accept;

  for (genvar c = 0; c < NUM_CAN; c++) begin : g_channel
    can_header_t header;

    kgw_can_egress_channel u_channel (
      .clk(clk),
      .rst_n(rst_n),
      .operational(operational),
      .enable(channel_enable_q[c]),
      .now(now),
      .now_near(now_near_q),
      .limit(backlog_limit_q[c]),
      .arrive_valid(arrive_valid[c]),
      .arrive_frame(arrival_frame_q),
      .arrive_ready(arrive_ready[c]),
      .drop_valid(drop_valid[c]),
      .drop_count(drop_count[c]),
      .drop_cells(drop_cells[c]),
      .drop_ready(drop_ready[c]),
      .release_valid(release_valid[c]),
      .release_count(release_count[c]),
      .release_cells(release_cells[c]),
      .release_ready(release_ready[c]),
      .read_request_valid(payload_request_valid[c]),
      .read_request_handle(payload_request_handle[c]),
      .read_request_slot(payload_request_slot[c]),
      .read_request_accept(read_accept[c]),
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
      .event_queue_full(event_queue_full[c]),
      .queued(queued[c]),
      .backlog_count(backlog_count[c]),
      .key_count(key_count[c]),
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
  logic stat_issue;
  logic pick_load;
  logic pick_valid_q;
  logic [EVENT_SOURCES-1:0] pick_onehot_q;
  logic [$clog2(EVENT_SOURCES)-1:0] pick_index_q;
  logic [EVENT_SOURCES-1:0] pick_request;
  logic [EVENT_INDEXES-1:0] index_request;
  logic [EVENT_INDEXES-1:0][2:0] index_kind;
  // One-hot grant is not needed beside its index
  // verilator lint_off UNUSEDSIGNAL
  logic [EVENT_INDEXES-1:0] index_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic [$clog2(EVENT_INDEXES)-1:0] index_grant_index;
  logic stat_valid_q;
  stat_event_t stat_data_q;

  // Arrival decision
  logic arrival_bad_channel;
  logic bad_valid_q;
  logic [1:0] bad_count_q;
  cell_t [FRAME_CELLS-1:0] bad_cells_q;
  logic bad_release_ready;
  logic event_room;

  // A channel has at most one frame between here and its drop decision, so one count is kept spare
  assign arrival_bad_channel = arrival_channel_q >= can_ch_t'(NUM_CAN);
  assign event_room = arrival_bad_channel ? (pending_q[arrival_channel_q][KIND_BAD_CHANNEL] != '1)
                      : ((pending_q[arrival_channel_q][KIND_QUEUE_FULL] < PENDING_W'(254))
                         && (!arrival_late_q || pending_q[arrival_channel_q][KIND_LATE] != '1));

  always_comb begin
    arrive_valid = '0;
    arrival_take = 1'b0;
    if (arrival_valid_q && operational && event_room) begin
      if (arrival_bad_channel) begin
        arrival_take = !bad_valid_q;
      end else begin
        arrive_valid[arrival_channel_q] = 1'b1;
        arrival_take = |(arrive_ready & arrive_valid);
      end
    end
  end

  // Frames for a missing channel go straight to the free engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_valid_q <= 1'b0;
    end else if (arrival_take && arrival_bad_channel) begin
      bad_valid_q <= 1'b1;
    end else if (bad_release_ready) begin
      bad_valid_q <= 1'b0;
    end
    if (arrival_take && arrival_bad_channel) begin
      bad_count_q <= arrival_frame_q.cell_count;
      bad_cells_q <= arrival_frame_q.cells;
    end
  end

  // Late count register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_count_q <= '0;
    end else if (arrival_take && !arrival_bad_channel && arrival_late_q && late_count_q != '1) begin
      late_count_q <= late_count_q + 32'd1;
    end
  end

  // Buffer access
  logic [FREE_SOURCES-1:0] free_request;
  logic [FREE_SOURCES-1:0] free_ready;

  assign free_request = {bad_valid_q, drop_valid, release_valid};
  assign release_ready = free_ready[NUM_CAN-1:0];
  assign drop_ready = free_ready[2*NUM_CAN-1:NUM_CAN];
  assign bad_release_ready = free_ready[2*NUM_CAN];

  kgw_can_egress_buffer #(
    .FREE_SOURCES(FREE_SOURCES)
  ) u_buffer (
    .clk(clk),
    .rst_n(rst_n),
    .buffer(buffer),
    .free_request(free_request),
    .free_count({bad_count_q, drop_count, release_count}),
    .free_cells({bad_cells_q, drop_cells, release_cells}),
    .free_ready(free_ready),
    .payload_request_valid(payload_request_valid),
    .payload_request_handle(payload_request_handle),
    .payload_request_slot(payload_request_slot),
    .read_accept(read_accept),
    .read_data_valid(read_data_valid),
    .read_data_slot(read_slot_out)
  );

  // Collect events
  always_comb begin
    pending_add = '0;
    for (int c = 0; c < NUM_CAN; c++) begin
      pending_add[c][KIND_FRAME_OUT] = event_frame_out[c];
      pending_add[c][KIND_ABORT] = event_abort[c];
      pending_add[c][KIND_STALE] = event_stale[c];
      pending_add[c][KIND_QUEUE_FULL] = event_queue_full[c];
    end
    if (arrival_take && arrival_bad_channel) begin
      pending_add[arrival_channel_q][KIND_BAD_CHANNEL] = 1'b1;
    end
    if (arrival_take && !arrival_bad_channel && arrival_late_q) begin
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

  // Pick the next event one clock ahead of its issue, so the arbiter is off the count update
  // Each index takes its lowest pending kind, and the indexes share the output round robin.
  assign stat_issue = pick_valid_q && (!stat_valid_q || stat.ready);
  assign pick_load = !pick_valid_q || stat_issue;
  assign pick_request = pending_nonzero & ~(pick_valid_q ? pick_onehot_q : '0);

  always_comb begin
    for (int index = 0; index < EVENT_INDEXES; index++) begin
      index_request[index] = |pick_request[index * EVENT_KINDS +: EVENT_KINDS];
      index_kind[index] = '0;
      for (int kind = EVENT_KINDS - 1; kind >= 0; kind--) begin
        if (pick_request[index * EVENT_KINDS + kind]) begin
          index_kind[index] = 3'(kind);
        end
      end
    end
  end

  kgw_rr_arb #(
    .N(EVENT_INDEXES)
  ) u_stat_arb (
    .clk(clk),
    .rst_n(rst_n),
    .req(index_request),
    .advance(pick_load && (|index_request)),
    .grant(index_grant),
    .grant_index(index_grant_index)
  );

  assign stat_grant_index = $clog2(EVENT_SOURCES)'(index_grant_index) * $clog2(EVENT_SOURCES)'(EVENT_KINDS)
                            + $clog2(EVENT_SOURCES)'(index_kind[index_grant_index]);
  assign stat_grant = (EVENT_SOURCES)'(|index_request) << stat_grant_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_onehot_q <= '0;
      pick_index_q <= '0;
    end else if (pick_load) begin
      pick_valid_q <= |index_request;
      pick_onehot_q <= stat_grant;
      pick_index_q <= stat_grant_index;
    end
  end

  // Saturate rather than wrap if the collector stalls for very long
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int index = 0; index < EVENT_INDEXES; index++) begin
        for (int kind = 0; kind < EVENT_KINDS; kind++) begin
          logic take;
          take = stat_issue && pick_onehot_q[index * EVENT_KINDS + kind];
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
    end else if (stat_issue) begin
      stat_valid_q <= 1'b1;
    end else if (stat.ready) begin
      stat_valid_q <= 1'b0;
    end
    if (stat_issue) begin
      stat_data_q.set <= STAT_SET_CHANNEL;
      stat_data_q.index <= STREAM_W'(pick_index_q / EVENT_KINDS);
      stat_data_q.counter <= kind_counter(32'(pick_index_q % EVENT_KINDS));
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
  logic [2:0] csr_channel;

  assign csr.req_ready = operational && !csr_resp_valid_q;
  assign csr_take = csr.req_valid && csr.req_ready;
  assign csr_offset = csr.req_addr;
  assign csr_channel = csr_offset[2:0];

  // Pad the per-channel words to eight, so the offset bits select without running past the end
  logic [7:0][31:0] limit_words;
  logic [7:0][31:0] status_words;
  always_comb begin
    limit_words = '0;
    status_words = '0;
    for (int c = 0; c < NUM_CAN; c++) begin
      logic [7:0] keys_shown;
      keys_shown = key_count[c][KEY_COUNT_W-1] ? 8'hFF : key_count[c][7:0];
      limit_words[c] = 32'(backlog_limit_q[c]);
      status_words[c] = {keys_shown, backlog_count[c], next_tag[c], can_tx_abort_request[c], 1'b0,
                         handover_state[c], 2'd0, queued[c]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_resp_valid_q <= 1'b0;
      csr_resp_error_q <= 1'b0;
      csr_resp_rdata_q <= '0;
      channel_enable_q <= '1;
      for (int c = 0; c < NUM_CAN; c++) begin
        backlog_limit_q[c] <= BACKLOG_LIMIT_RESET;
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
        end else if (csr_offset >= REG_BACKLOG_LIMIT_BASE && csr_offset < REG_BACKLOG_LIMIT_BASE + CSR_ADDR_W'(NUM_CAN)) begin
          csr_resp_rdata_q <= limit_words[csr_channel];
          if (csr.req_write) begin
            if (csr.req_wdata[31:BACKLOG_W] != '0) begin
              csr_resp_error_q <= 1'b1;
            end else begin
              backlog_limit_q[csr_channel] <= csr.req_wdata[BACKLOG_W-1:0];
            end
          end
        end else if (csr_offset >= REG_CHANNEL_STATUS_BASE && csr_offset < REG_CHANNEL_STATUS_BASE + CSR_ADDR_W'(NUM_CAN)) begin
          csr_resp_rdata_q <= status_words[csr_channel];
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
