// Slot calendar and packer

module kgw_packer
  import kgw_pkg::*;
  import kgw_packer_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  output logic init_done,
  kgw_csr_if.unit csr,
  kgw_table_if.unit tables,
  kgw_stat_if.reporter stat,
  kgw_time_if.sink time_bus,
  kgw_fabric_sink_if.consumer fabric_in,
  kgw_fabric_src_if.producer fabric_out,
  kgw_buf_if.client buffer,
  kgw_cycle_if.follower cycle [NUM_PORTS],
  kgw_frer_gen_if.requester frer
);

  localparam int unsigned BUFFER_QUEUE_DEPTH = 2;

  typedef struct packed {
    cell_t                handle;
    logic [CELL_BITS-1:0] data;
  } cell_write_t;

  logic queue_sweep_done;
  logic select_sweep_done;
  logic regs_sweep_done;

  // Intake and queue pipeline
  logic           desc_write_valid;
  cell_t          desc_write_handle;
  record_desc_t   desc_write_data;
  logic           link_write_valid;
  cell_t          link_write_handle;
  cell_t          link_write_next;
  logic           request_valid;
  logic           request_ready;
  queue_request_t request;
  logic           snapshot_hold;
  logic           snapshot_valid;
  can_ch_t        snapshot_channel;
  cell_t          snapshot_head;
  logic [CELL_COUNT_W-1:0] snapshot_count;

  // Prefetch and selection
  logic             build_start;
  time_t            build_now;
  logic [AGE_W-1:0] max_age;
  logic [AGE_W-1:0] aging_threshold;
  logic             flush;
  logic [NUM_CAN-1:0] head_valid;
  window_entry_t    head [NUM_CAN];
  logic [NUM_CAN-1:0] empty;
  logic [NUM_CAN-1:0] pop;
  logic             take_valid;
  logic             take_ready;
  record_ref_t      take_record;
  logic             drop_valid;
  logic             drop_ready;
  drop_entry_t      drop_data;
  logic             container_start;
  container_info_t  container_info;
  logic             selection_done;
  logic [RECORD_COUNT_W-1:0] selected_count;
  logic [RECORD_BYTES_W-1:0] selected_bytes;
  logic             build_done;
  logic             select_busy;
  logic             build_busy;

  // Calendars
  logic [NUM_PORTS-1:0] fire_valid;
  logic [NUM_PORTS-1:0] fire_ready;
  slot_fire_t       fire_data [NUM_PORTS];
  logic [NUM_PORTS-1:0] admin_valid;
  logic             admin_write;
  logic [CAL_INDEX_W-1:0] admin_index;
  logic [CAL_ENTRY_W-1:0] admin_wdata;
  logic [CAL_ENTRY_W-1:0] admin_rdata [NUM_PORTS];
  logic [NUM_PORTS-1:0] admin_length_write;
  logic [CAL_LENGTH_W-1:0] admin_length_wdata;
  logic [CAL_LENGTH_W-1:0] admin_length [NUM_PORTS];
  logic [CAL_LENGTH_W-1:0] operating_length [NUM_PORTS];
  logic [NUM_PORTS-1:0] operating_bank;
  logic [NUM_PORTS-1:0] calendar_active;
  logic [NUM_PORTS-1:0] change_armed;
  logic [NUM_PORTS-1:0][2:0] restart_count;

  // Settings
  stream_config_t   config_data;
  logic             config_read;
  stream_t          config_stream;
  logic [47:0]      source_mac [NUM_PORTS];
  logic [QUANTUM_W-1:0] quantum [NUM_CAN];

  // Sender and release
  logic [NUM_PORTS-1:0] list_push;
  cell_t            list_handle;
  logic             packet_valid;
  logic             packet_ready;
  packet_entry_t    packet_data;
  logic             send_room;
  logic             copied_valid;
  logic             copied_ready;
  cell_t            copied_handle;
  logic             abandoned_valid;
  logic             abandoned_ready;
  cell_t            abandoned_handle;
  logic             container_stat_valid;
  logic             container_stat_ready;
  stat_event_t      container_stat;

  // Buffer requests ahead of their queues
  logic             alloc_offer;
  logic             alloc_taken;
  account_t         alloc_account;
  logic             write_offer;
  logic             write_taken;
  cell_write_t      write_in;
  cell_write_t      write_head;
  logic [$clog2(BUFFER_QUEUE_DEPTH+1)-1:0] writes_queued;
  logic             read_offer;
  logic             read_taken;
  cell_t            read_handle;
  logic             free_offer;
  logic             free_taken;
  cell_t            free_handle;

  assign init_done = queue_sweep_done && select_sweep_done && regs_sweep_done;

  kgw_packer_queue u_queue (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .sweep_done(queue_sweep_done),
    .in_valid(fabric_in.valid[VC_SCHEDULED]),
    .in_ready(fabric_in.ready[VC_SCHEDULED]),
    .in_flit(fabric_in.flit[VC_SCHEDULED]),
    .desc_write_valid(desc_write_valid),
    .desc_write_handle(desc_write_handle),
    .desc_write_data(desc_write_data),
    .link_write_valid(link_write_valid),
    .link_write_handle(link_write_handle),
    .link_write_next(link_write_next),
    .request_valid(request_valid),
    .request_ready(request_ready),
    .request(request),
    .hold_tails(snapshot_hold),
    .snapshot_valid(snapshot_valid),
    .snapshot_channel(snapshot_channel),
    .snapshot_head(snapshot_head),
    .snapshot_count(snapshot_count)
  );

  // Take records on the scheduled lane only
  assign fabric_in.ready[VC_BEST_EFFORT] = 1'b0;

  kgw_packer_prefetch u_prefetch (
    .clk(clk),
    .rst_n(rst_n),
    .desc_write_valid(desc_write_valid),
    .desc_write_handle(desc_write_handle),
    .desc_write_data(desc_write_data),
    .link_write_valid(link_write_valid),
    .link_write_handle(link_write_handle),
    .link_write_next(link_write_next),
    .build_start(build_start),
    .now(build_now),
    .max_age(max_age),
    .aging_threshold(aging_threshold),
    .flush(flush),
    .snapshot_valid(snapshot_valid),
    .snapshot_channel(snapshot_channel),
    .snapshot_head(snapshot_head),
    .snapshot_count(snapshot_count),
    .head_valid(head_valid),
    .head(head),
    .empty(empty),
    .pop(pop)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign change_armed[port] = cycle[port].change_armed;

    // Count the port's restarts modulo 8, as its egress scheduler does
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        restart_count[port] <= '0;
      end else if (cycle[port].restart) begin
        restart_count[port] <= restart_count[port] + 1'b1;
      end
    end

    kgw_packer_calendar u_calendar (
      .clk(clk),
      .rst_n(rst_n),
      .operational(operational),
      .linear_ns(time_bus.linear_ns),
      .running(cycle[port].running),
      .cycle_time(cycle[port].cycle_time),
      .base_time(cycle[port].base_time),
      .packing_lead(cycle[port].packing_lead),
      .change_armed(cycle[port].change_armed),
      .next_cycle_time(cycle[port].next_cycle_time),
      .next_base_time(cycle[port].next_base_time),
      .restart(cycle[port].restart),
      .restart_count(restart_count),
      .admin_valid(admin_valid[port]),
      .admin_write(admin_write),
      .admin_index(admin_index),
      .admin_wdata(admin_wdata),
      .admin_rdata(admin_rdata[port]),
      .admin_length_write(admin_length_write[port]),
      .admin_length_wdata(admin_length_wdata),
      .admin_length(admin_length[port]),
      .operating_length(operating_length[port]),
      .operating_bank(operating_bank[port]),
      .active(calendar_active[port]),
      .fire_valid(fire_valid[port]),
      .fire_ready(fire_ready[port]),
      .fire_data(fire_data[port])
    );
  end

  kgw_packer_select u_select (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .sweep_done(select_sweep_done),
    .pause_request(tables.pause_request),
    .paused(tables.paused),
    .busy(select_busy),
    .fire_valid(fire_valid),
    .fire_ready(fire_ready),
    .fire_data(fire_data),
    .send_ready(send_room),
    .config_read(config_read),
    .config_stream(config_stream),
    .config_data(config_data),
    .quantum(quantum),
    .monotonic_ns(time_bus.monotonic_ns),
    .request_valid(request_valid),
    .request_ready(request_ready),
    .request(request),
    .snapshot_hold(snapshot_hold),
    .build_start(build_start),
    .build_now(build_now),
    .max_age(max_age),
    .aging_threshold(aging_threshold),
    .flush(flush),
    .head_valid(head_valid),
    .head(head),
    .empty(empty),
    .pop(pop),
    .take_valid(take_valid),
    .take_ready(take_ready),
    .take_record(take_record),
    .drop_valid(drop_valid),
    .drop_ready(drop_ready),
    .drop_data(drop_data),
    .container_start(container_start),
    .container_info(container_info),
    .selection_done(selection_done),
    .selected_count(selected_count),
    .selected_bytes(selected_bytes),
    .build_done(build_done)
  );

  kgw_packer_build u_build (
    .clk(clk),
    .rst_n(rst_n),
    .container_start(container_start),
    .container_info(container_info),
    .take_valid(take_valid),
    .take_ready(take_ready),
    .take_record(take_record),
    .selection_done(selection_done),
    .selected_count(selected_count),
    .selected_bytes(selected_bytes),
    .build_done(build_done),
    .busy(build_busy),
    .writes_queued(writes_queued != '0),
    .source_mac(source_mac),
    .frer_req_valid(frer.req_valid),
    .frer_req_ready(frer.req_ready),
    .frer_req_stream(frer.req_stream),
    .frer_resp_valid(frer.resp_valid),
    .frer_resp_sequence(frer.resp_sequence),
    .alloc_valid(alloc_offer),
    .alloc_ready(alloc_taken),
    .alloc_account(alloc_account),
    .alloc_resp_valid(buffer.alloc_resp_valid),
    .alloc_resp_ok(buffer.alloc_resp_ok),
    .alloc_resp_handle(buffer.alloc_resp_handle),
    .write_valid(write_offer),
    .write_ready(write_taken),
    .write_handle(write_in.handle),
    .write_data(write_in.data),
    .read_valid(read_offer),
    .read_ready(read_taken),
    .read_handle(read_handle),
    .read_resp_valid(buffer.read_resp_valid),
    .read_resp_data(buffer.read_resp_data),
    .free_valid(copied_valid),
    .free_ready(copied_ready),
    .free_handle(copied_handle),
    .list_push(list_push),
    .list_handle(list_handle),
    .packet_valid(packet_valid),
    .packet_ready(packet_ready),
    .packet_data(packet_data),
    .stat_valid(container_stat_valid),
    .stat_ready(container_stat_ready),
    .stat_event(container_stat)
  );

  // Queue buffer requests in flops before the buffer manager
  // The buffer manager arbitrates its clients in the clock of the request, so a request formed
  // from the builder's state made a path through its arbiters into the other clients.
  kgw_fifo #(
    .WIDTH($bits(account_t)),
    .DEPTH(BUFFER_QUEUE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_alloc_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(alloc_offer),
    .in_ready(alloc_taken),
    .in_data(alloc_account),
    .out_valid(buffer.alloc_valid),
    .out_ready(buffer.alloc_ready),
    .out_data(buffer.alloc_account),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // The builder hands a copy to the sender only once this queue is empty
  kgw_fifo #(
    .WIDTH($bits(cell_write_t)),
    .DEPTH(BUFFER_QUEUE_DEPTH),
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
    .count(writes_queued)
  );

  assign buffer.write_handle = write_head.handle;
  assign buffer.write_data = write_head.data;

  kgw_fifo #(
    .WIDTH(CELL_W),
    .DEPTH(BUFFER_QUEUE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_read_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(read_offer),
    .in_ready(read_taken),
    .in_data(read_handle),
    .out_valid(buffer.read_valid),
    .out_ready(buffer.read_ready),
    .out_data(buffer.read_handle),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  kgw_fifo #(
    .WIDTH(CELL_W),
    .DEPTH(BUFFER_QUEUE_DEPTH),
    .REGISTERED_HEAD(1'b1)
  ) u_free_queue (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(free_offer),
    .in_ready(free_taken),
    .in_data(free_handle),
    .out_valid(buffer.free_valid),
    .out_ready(buffer.free_ready),
    .out_data(buffer.free_handle),
    // Fill level not used
    /* verilator lint_off PINCONNECTEMPTY */
    .count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Leave the buffer link port idle, the packer keeps its own record lists
  assign buffer.link_write_valid = 1'b0;
  assign buffer.link_write_handle = '0;
  assign buffer.link_write_next = '0;
  assign buffer.link_read_valid = 1'b0;
  assign buffer.link_read_handle = '0;

  kgw_packer_send u_send (
    .clk(clk),
    .rst_n(rst_n),
    .list_push(list_push),
    .list_handle(list_handle),
    .packet_valid(packet_valid),
    .packet_ready(packet_ready),
    .packet_data(packet_data),
    .room(send_room),
    .out_valid(fabric_out.valid[VC_SCHEDULED]),
    .out_ready(fabric_out.ready[VC_SCHEDULED]),
    .out_flit(fabric_out.flit[VC_SCHEDULED]),
    .free_valid(abandoned_valid),
    .free_ready(abandoned_ready),
    .free_handle(abandoned_handle)
  );

  assign fabric_out.valid[VC_BEST_EFFORT] = 1'b0;
  assign fabric_out.flit[VC_BEST_EFFORT] = '0;

  kgw_packer_release u_release (
    .clk(clk),
    .rst_n(rst_n),
    .drop_valid(drop_valid),
    .drop_ready(drop_ready),
    .drop_data(drop_data),
    .copied_valid(copied_valid),
    .copied_ready(copied_ready),
    .copied_handle(copied_handle),
    .abandoned_valid(abandoned_valid),
    .abandoned_ready(abandoned_ready),
    .abandoned_handle(abandoned_handle),
    .container_stat_valid(container_stat_valid),
    .container_stat_ready(container_stat_ready),
    .container_stat(container_stat),
    .free_valid(free_offer),
    .free_ready(free_taken),
    .free_handle(free_handle),
    .stat_valid(stat.valid),
    .stat_ready(stat.ready),
    .stat_event(stat.event_data)
  );

  kgw_packer_regs u_regs (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .sweep_done(regs_sweep_done),
    .csr_req_valid(csr.req_valid),
    .csr_req_ready(csr.req_ready),
    .csr_req_write(csr.req_write),
    .csr_req_addr(csr.req_addr),
    .csr_req_wdata(csr.req_wdata),
    .csr_resp_valid(csr.resp_valid),
    .csr_resp_error(csr.resp_error),
    .csr_resp_rdata(csr.resp_rdata),
    .table_req_valid(tables.req_valid),
    .table_req_ready(tables.req_ready),
    .table_req_write(tables.req_write),
    .table_req_table(tables.req_table),
    .table_req_index(tables.req_index),
    .table_req_data(tables.req_data),
    .table_resp_valid(tables.resp_valid),
    .table_resp_error(tables.resp_error),
    .table_resp_data(tables.resp_data),
    .config_read(config_read),
    .config_stream(config_stream),
    .config_data(config_data),
    .admin_valid(admin_valid),
    .admin_write(admin_write),
    .admin_index(admin_index),
    .admin_wdata(admin_wdata),
    .admin_rdata(admin_rdata),
    .admin_length_write(admin_length_write),
    .admin_length_wdata(admin_length_wdata),
    .admin_length(admin_length),
    .operating_length(operating_length),
    .operating_bank(operating_bank),
    .calendar_active(calendar_active),
    .change_armed(change_armed),
    .init_done(init_done),
    .build_busy(select_busy || build_busy),
    .source_mac(source_mac),
    .quantum(quantum)
  );

endmodule
