// Egress scheduler, one per port

module kgw_egress_sched
  import kgw_pkg::*;
  import kgw_egress_sched_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input logic clk,
  input logic rst_n,
  input logic operational,
  output logic init_done,
  kgw_csr_if.unit csr,
  kgw_table_if.unit tables,
  kgw_stat_if.reporter stat,
  kgw_time_if.sink time_bus,
  kgw_fabric_sink_if.consumer fabric_in,
  kgw_buf_if.client buffer,
  kgw_cycle_if.timer cycle,
  output logic [31:0] tx_express_tdata,
  output logic [3:0]  tx_express_tkeep,
  output logic        tx_express_tlast,
  output logic        tx_express_tvalid,
  input  logic        tx_express_tready,
  output logic [31:0] tx_preempt_tdata,
  output logic [3:0]  tx_preempt_tkeep,
  output logic        tx_preempt_tlast,
  output logic        tx_preempt_tvalid,
  input  logic        tx_preempt_tready,
  output logic        hold_request,
  output logic [NUM_TC-1:0] gate_state,
  output logic [1:0]  timestamp_valid,
  output logic [1:0][7:0] timestamp_tag,
  output logic        timestamp_drop_valid,
  output logic [7:0]  timestamp_drop_tag
);

  // Link RAM and free requesters
  localparam int unsigned LINK_EXPRESS = 0;
  localparam int unsigned LINK_PREEMPT = 1;
  localparam int unsigned LINK_STAGE = 2;
  localparam int unsigned LINK_DROP = 3;
  localparam int unsigned FREE_EXPRESS = 0;
  localparam int unsigned FREE_PREEMPT = 1;
  localparam int unsigned FREE_DROP = 2;
  localparam int unsigned FREE_INTAKE = 3;

  time_t now;

  // Configuration
  logic [31:0] admin_cycle_time;
  logic [LINEAR_W-1:0] admin_base_time;
  logic [31:0] admin_hold_advance;
  logic [31:0] admin_release_advance;
  time_t packing_lead;
  logic [7:0] byte_time;
  logic [1:0][8:0] entry_count;
  logic arm_request;
  tc_config_t [NUM_TC-1:0] tc_config;
  logic [NUM_TC-1:0][FRAME_LEN_W-1:0] max_length;

  // Class windows
  logic walk_read;
  logic [8:0] walk_read_addr;
  logic walk_read_grant;
  logic [GATE_ENTRY_W-1:0] walk_read_data;
  logic last_event_known;
  logic last_event_hold;
  logic last_event_pending;
  logic change_armed_before;
  logic change_taken;
  logic [NUM_TC-1:0] window_check;
  logic [NUM_TC-1:0][31:0] window_limit;

  // Timer
  logic running;
  logic admin_bank;
  logic [31:0] oper_cycle_time;
  logic [LINEAR_W-1:0] oper_base_time;
  logic [31:0] oper_hold_advance;
  logic [31:0] oper_release_advance;
  logic arming;
  logic change_armed;
  logic [LINEAR_W-1:0] next_base_time;
  logic swap_near;
  logic swap_near_rise;
  logic step_pending;
  logic restarting;
  logic rebuild;
  time_t rebuild_start;
  logic restart_pulse;
  logic [31:0] restart_count;

  // Gate list
  logic entry_write;
  logic [8:0] entry_write_addr;
  logic [GATE_ENTRY_W-1:0] entry_write_data;
  logic entry_read;
  logic [8:0] entry_read_addr;
  logic entry_read_ready;
  logic entry_read_valid;
  logic [GATE_ENTRY_W-1:0] entry_read_data;
  logic swap_event;
  logic settled;
  time_t [NUM_TC-1:0] close_time;
  logic [NUM_TC-1:0] close_infinite;
  logic [7:0] current_index;
  logic current_bank;

  // Queues and staging
  logic intake_link_valid;
  cell_t intake_link_handle;
  cell_t intake_link_next;
  logic intake_link_ready;
  logic intake_free_valid;
  cell_t intake_free_handle;
  logic intake_free_ready;
  logic intake_stat_valid;
  stat_event_t intake_stat_event;
  logic intake_stat_report;
  logic [7:0] intake_stat_tag;
  logic intake_stat_ready;
  logic pop_valid;
  logic [TC_W-1:0] pop_tc;
  logic pop_ready;
  logic pop_done;
  logic [TC_W-1:0] pop_done_tc;
  frame_desc_t pop_desc;
  logic pop_stale;
  logic [NUM_TC-1:0][SLOT_W:0] queue_count;
  logic [NUM_TC-1:0] count_empty;
  logic [SLOT_W:0] slots_in_use;

  logic stage_read_valid;
  cell_t stage_read_handle;
  logic [TC_W-1:0] stage_read_tc;
  logic stage_cell_valid;
  logic stage_link_valid;
  cell_t stage_link_handle;
  logic [NUM_TC-1:0] fresh;
  logic [NUM_TC-1:0] queue_empty;
  frame_desc_t [NUM_TC-1:0] staged_desc;
  logic [NUM_TC-1:0] staged_stale;
  logic [NUM_TC-1:0][CELL_BITS-1:0] staged_cell;
  cell_t [NUM_TC-1:0] staged_next;
  logic [NUM_TC-1:0][7:0] staged_cells;
  logic [NUM_TC-1:0][31:0] wire_time;

  // Selection and engines
  logic [NUM_TC-1:0] consume;
  logic start_express;
  logic start_preempt;
  logic start_drop;
  logic select_stat_valid;
  stat_event_t select_stat_event;
  logic select_stat_report;
  logic [7:0] select_stat_tag;
  logic select_stat_ready;
  logic express_busy;
  logic preempt_busy;
  logic drop_busy;
  logic launch_express;
  logic launch_preempt;
  logic launch_drop;
  logic [NUM_TC-1:0] launch_class;
  frame_desc_t launch_desc;
  logic [CELL_BITS-1:0] launch_cell;
  cell_t launch_next;
  logic [7:0] launch_cells;
  logic express_taken;
  logic preempt_taken;
  logic drop_taken;
  logic express_timestamp;
  logic [7:0] express_tag;
  logic preempt_timestamp;
  logic [7:0] preempt_tag;

  // Cell access
  logic [3:0] link_req_valid;
  cell_t [3:0] link_req_handle;
  logic [3:0] link_req_grant;
  logic [3:0] link_resp_valid;
  cell_t link_resp_next;
  logic [2:0] read_req_valid;
  cell_t [2:0] read_req_handle;
  logic [2:0] read_req_grant;
  logic read_resp_valid;
  read_tag_t read_resp_tag;
  logic [CELL_BITS-1:0] read_resp_data;
  logic [3:0] free_req_valid;
  cell_t [3:0] free_req_handle;
  logic [3:0] free_req_grant;
  // Read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(READ_TAG_DEPTH+1)-1:0] reads_outstanding;
  logic [TC_W-1:0] chosen_tc;
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_TC-1:0] stage_occupied;
  logic start_second;
  logic express_read_valid;
  cell_t express_read_handle;
  logic preempt_read_valid;
  cell_t preempt_read_handle;
  logic stat_load;

  // Take the low half of the time
  assign now = time_bus.linear_ns[TIME_W-1:0];

  // First-word handshakes of tagged frames, for the host's timestamp reports
  assign timestamp_valid = {preempt_timestamp, express_timestamp};
  assign timestamp_tag = {preempt_tag, express_tag};

  // End init at once. Nothing needs clearing because descriptor slots are
  // handed out fresh before any is recycled.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Registers and tables
  kgw_egress_sched_regs #(
    .PORT(PORT)
  ) u_regs (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .now(time_bus.linear_ns),
    .admin_cycle_time(admin_cycle_time),
    .admin_base_time(admin_base_time),
    .admin_hold_advance(admin_hold_advance),
    .admin_release_advance(admin_release_advance),
    .packing_lead(packing_lead),
    .byte_time(byte_time),
    .entry_count(entry_count),
    .arm_request(arm_request),
    .tc_config(tc_config),
    .running(running),
    .admin_bank(admin_bank),
    .arming(arming),
    .change_armed(change_armed),
    .restarting(restarting),
    .last_event_pending(last_event_pending),
    .oper_cycle_time(oper_cycle_time),
    .oper_base_time(oper_base_time),
    .next_base_time(next_base_time),
    .current_index(current_index),
    .current_bank(current_bank),
    .restart_count(restart_count),
    .slots_in_use(slots_in_use),
    .entry_write(entry_write),
    .entry_write_addr(entry_write_addr),
    .entry_write_data(entry_write_data),
    .entry_read(entry_read),
    .entry_read_addr(entry_read_addr),
    .entry_read_ready(entry_read_ready),
    .entry_read_valid(entry_read_valid),
    .entry_read_data(entry_read_data),
    .express_timestamp(express_timestamp),
    .express_tag(express_tag),
    .preempt_timestamp(preempt_timestamp),
    .preempt_tag(preempt_tag)
  );

  // Cycle timer
  kgw_egress_sched_timer u_timer (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .now(time_bus.linear_ns),
    .step_valid(time_bus.step_valid),
    .step_offset(time_bus.step_offset),
    .admin_cycle_time(admin_cycle_time),
    .admin_base_time(admin_base_time),
    .admin_hold_advance(admin_hold_advance),
    .admin_release_advance(admin_release_advance),
    .packing_lead(packing_lead),
    .arm_request(arm_request),
    .swap_event(swap_event),
    .last_event_pending(last_event_pending),
    .running(running),
    .admin_bank(admin_bank),
    .oper_cycle_time(oper_cycle_time),
    .oper_base_time(oper_base_time),
    .oper_hold_advance(oper_hold_advance),
    .oper_release_advance(oper_release_advance),
    .arming(arming),
    .change_armed(change_armed),
    .next_base_time(next_base_time),
    .swap_near(swap_near),
    .swap_near_rise(swap_near_rise),
    .step_pending(step_pending),
    .restarting(restarting),
    .rebuild(rebuild),
    .rebuild_start(rebuild_start),
    .restart_pulse(restart_pulse),
    .restart_count(restart_count)
  );

  // Detect the swap to the armed list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_armed_before <= 1'b0;
    end else begin
      change_armed_before <= change_armed;
    end
  end

  assign change_taken = change_armed_before && !change_armed;

  // Class windows of the armed list, in force from its swap
  kgw_egress_sched_window u_window (
    .clk(clk),
    .rst_n(rst_n),
    .start(arm_request),
    .bank(admin_bank),
    .count(entry_count[admin_bank]),
    .cycle_time(admin_cycle_time),
    .read_valid(walk_read),
    .read_addr(walk_read_addr),
    .read_grant(walk_read_grant),
    .read_data(walk_read_data),
    .change_taken(change_taken),
    .window_check(window_check),
    .window_limit(window_limit),
    .last_event_known(last_event_known),
    .last_event_hold(last_event_hold),
    .last_event_pending(last_event_pending)
  );

  // Schedule seen by the packer
  assign cycle.running = running;
  assign cycle.cycle_time = oper_cycle_time;
  assign cycle.base_time = oper_base_time;
  assign cycle.packing_lead = packing_lead;
  assign cycle.change_armed = change_armed;
  assign cycle.next_cycle_time = admin_cycle_time;
  assign cycle.next_base_time = next_base_time;
  assign cycle.restart = restart_pulse;

  // Gate list
  kgw_egress_sched_gate_list u_gate_list (
    .clk(clk),
    .rst_n(rst_n),
    .now(now),
    .entry_write(entry_write),
    .entry_write_addr(entry_write_addr),
    .entry_write_data(entry_write_data),
    .entry_read(entry_read),
    .entry_read_addr(entry_read_addr),
    .entry_read_ready(entry_read_ready),
    .entry_read_valid(entry_read_valid),
    .entry_read_data(entry_read_data),
    .walk_read(walk_read),
    .walk_read_addr(walk_read_addr),
    .walk_read_grant(walk_read_grant),
    .walk_read_data(walk_read_data),
    .entry_count(entry_count),
    .running(running),
    .admin_bank(admin_bank),
    .oper_cycle_time(oper_cycle_time),
    .admin_cycle_time(admin_cycle_time),
    .oper_hold_advance(oper_hold_advance),
    .oper_release_advance(oper_release_advance),
    .admin_hold_advance(admin_hold_advance),
    .admin_release_advance(admin_release_advance),
    .swap_time(next_base_time[TIME_W-1:0]),
    .swap_near(swap_near),
    .swap_near_rise(swap_near_rise),
    .step_pending(step_pending),
    .restarting(restarting),
    .rebuild(rebuild),
    .rebuild_start(rebuild_start),
    .last_event_known(last_event_known),
    .last_event_hold(last_event_hold),
    .swap_event(swap_event),
    .gate_state(gate_state),
    .settled(settled),
    .close_time(close_time),
    .close_infinite(close_infinite),
    .hold_request(hold_request),
    .current_index(current_index),
    .current_bank(current_bank)
  );

  // Collect the class length limits
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      max_length[tc] = tc_config[tc].max_length;
    end
  end

  // Class queues
  kgw_egress_sched_queues #(
    .PORT(PORT)
  ) u_queues (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .restart_pulse(restart_pulse),
    .in_valid(fabric_in.valid),
    .in_ready(fabric_in.ready),
    .in_flit(fabric_in.flit),
    .max_length(max_length),
    .link_write_valid(intake_link_valid),
    .link_write_handle(intake_link_handle),
    .link_write_next(intake_link_next),
    .link_write_ready(intake_link_ready),
    .free_valid(intake_free_valid),
    .free_handle(intake_free_handle),
    .free_ready(intake_free_ready),
    .stat_valid(intake_stat_valid),
    .stat_event(intake_stat_event),
    .stat_report(intake_stat_report),
    .stat_tag(intake_stat_tag),
    .stat_ready(intake_stat_ready),
    .pop_valid(pop_valid),
    .pop_tc(pop_tc),
    .pop_ready(pop_ready),
    .pop_done(pop_done),
    .pop_done_tc(pop_done_tc),
    .pop_desc(pop_desc),
    .pop_stale(pop_stale),
    .queue_count(queue_count),
    .count_empty(count_empty),
    .slots_in_use(slots_in_use)
  );

  // Head frame staging
  assign stage_cell_valid = read_resp_valid && read_resp_tag.reader == READER_STAGE;

  kgw_egress_sched_stage u_stage (
    .clk(clk),
    .rst_n(rst_n),
    .queue_count(queue_count),
    .pop_valid(pop_valid),
    .pop_tc(pop_tc),
    .pop_ready(pop_ready),
    .pop_done(pop_done),
    .pop_done_tc(pop_done_tc),
    .pop_desc(pop_desc),
    .pop_stale(pop_stale),
    .restart_pulse(restart_pulse),
    .read_valid(stage_read_valid),
    .read_handle(stage_read_handle),
    .read_tc(stage_read_tc),
    .read_grant(read_req_grant[2]),
    .cell_valid(stage_cell_valid),
    .cell_tc(read_resp_tag.tc),
    .cell_data(read_resp_data),
    .link_valid(stage_link_valid),
    .link_handle(stage_link_handle),
    .link_grant(link_req_grant[LINK_STAGE]),
    .link_resp_valid(link_resp_valid[LINK_STAGE]),
    .link_resp_next(link_resp_next),
    .byte_time(byte_time),
    .consume(consume),
    .fresh(fresh),
    .occupied(stage_occupied),
    .staged_desc(staged_desc),
    .staged_stale(staged_stale),
    .staged_cell(staged_cell),
    .staged_next(staged_next),
    .staged_cells(staged_cells),
    .wire_time(wire_time)
  );

  // Count a class as empty once its staged frame is gone too
  always_comb begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      queue_empty[tc] = count_empty[tc] && !stage_occupied[tc];
    end
  end

  // Frame selection
  kgw_egress_sched_select #(
    .PORT(PORT)
  ) u_select (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .now(now),
    .tc_config(tc_config),
    .gate_state(gate_state),
    .settled(settled),
    .close_time(close_time),
    .close_infinite(close_infinite),
    .fresh(fresh),
    .queue_empty(queue_empty),
    .staged_desc(staged_desc),
    .staged_stale(staged_stale),
    .wire_time(wire_time),
    .window_check(window_check),
    .window_limit(window_limit),
    .express_busy(express_taken),
    .preempt_busy(preempt_taken),
    .drop_busy(drop_taken),
    .consume(consume),
    .start_express(start_express),
    .start_preempt(start_preempt),
    .start_drop(start_drop),
    .chosen_tc(chosen_tc),
    .stat_valid(select_stat_valid),
    .stat_event(select_stat_event),
    .stat_report(select_stat_report),
    .stat_tag(select_stat_tag),
    .stat_ready(select_stat_ready)
  );

  // Launch the chosen frame in the next clock. The choice is registered as a one-hot class beside
  // the staged data, because the late choice would otherwise drive the wide data select and the
  // engines' fetch state in the same clock. The staged data of a consumed class holds through
  // the launch clock, because its next head frame is popped in that clock at the earliest and
  // lands two clocks later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_express <= 1'b0;
      launch_preempt <= 1'b0;
      launch_drop <= 1'b0;
      launch_class <= '0;
    end else begin
      launch_express <= start_express;
      launch_preempt <= start_preempt;
      launch_drop <= start_drop;
      launch_class <= consume;
    end
  end

  // Select the launched class's staged data
  always_comb begin
    launch_desc = '0;
    launch_cell = '0;
    launch_next = '0;
    launch_cells = '0;
    for (int tc = 0; tc < NUM_TC; tc++) begin
      if (launch_class[tc]) begin
        launch_desc = launch_desc | staged_desc[tc];
        launch_cell = launch_cell | staged_cell[tc];
        launch_next = launch_next | staged_next[tc];
        launch_cells = launch_cells | staged_cells[tc];
      end
    end
  end

  // Keep the choice off an engine until its launch has made it busy
  assign express_taken = express_busy || launch_express;
  assign preempt_taken = preempt_busy || launch_preempt;
  assign drop_taken = drop_busy || launch_drop;

  // Transmit engines
  kgw_egress_sched_tx u_express (
    .clk(clk),
    .rst_n(rst_n),
    .start(launch_express),
    .start_desc(launch_desc),
    .start_cell(launch_cell),
    .start_next(launch_next),
    .start_cells(launch_cells),
    .start_read_granted(read_req_grant[0] && launch_express),
    .busy(express_busy),
    .link_valid(link_req_valid[LINK_EXPRESS]),
    .link_handle(link_req_handle[LINK_EXPRESS]),
    .link_grant(link_req_grant[LINK_EXPRESS]),
    .link_resp_valid(link_resp_valid[LINK_EXPRESS]),
    .link_resp_next(link_resp_next),
    .read_valid(express_read_valid),
    .read_handle(express_read_handle),
    .read_grant(read_req_grant[0]),
    .cell_valid(read_resp_valid && read_resp_tag.reader == READER_EXPRESS),
    .cell_handle(read_resp_tag.handle),
    .cell_data(read_resp_data),
    .free_valid(free_req_valid[FREE_EXPRESS]),
    .free_handle(free_req_handle[FREE_EXPRESS]),
    .free_grant(free_req_grant[FREE_EXPRESS]),
    .tdata(tx_express_tdata),
    .tkeep(tx_express_tkeep),
    .tlast(tx_express_tlast),
    .tvalid(tx_express_tvalid),
    .tready(tx_express_tready),
    .timestamp_taken(express_timestamp),
    .timestamp_tag(express_tag)
  );

  kgw_egress_sched_tx u_preempt (
    .clk(clk),
    .rst_n(rst_n),
    .start(launch_preempt),
    .start_desc(launch_desc),
    .start_cell(launch_cell),
    .start_next(launch_next),
    .start_cells(launch_cells),
    .start_read_granted(read_req_grant[1] && launch_preempt),
    .busy(preempt_busy),
    .link_valid(link_req_valid[LINK_PREEMPT]),
    .link_handle(link_req_handle[LINK_PREEMPT]),
    .link_grant(link_req_grant[LINK_PREEMPT]),
    .link_resp_valid(link_resp_valid[LINK_PREEMPT]),
    .link_resp_next(link_resp_next),
    .read_valid(preempt_read_valid),
    .read_handle(preempt_read_handle),
    .read_grant(read_req_grant[1]),
    .cell_valid(read_resp_valid && read_resp_tag.reader == READER_PREEMPT),
    .cell_handle(read_resp_tag.handle),
    .cell_data(read_resp_data),
    .free_valid(free_req_valid[FREE_PREEMPT]),
    .free_handle(free_req_handle[FREE_PREEMPT]),
    .free_grant(free_req_grant[FREE_PREEMPT]),
    .tdata(tx_preempt_tdata),
    .tkeep(tx_preempt_tkeep),
    .tlast(tx_preempt_tlast),
    .tvalid(tx_preempt_tvalid),
    .tready(tx_preempt_tready),
    .timestamp_taken(preempt_timestamp),
    .timestamp_tag(preempt_tag)
  );

  // Head drop walker
  kgw_egress_sched_drop u_drop (
    .clk(clk),
    .rst_n(rst_n),
    .start(launch_drop),
    .start_desc(launch_desc),
    .start_next(launch_next),
    .busy(drop_busy),
    .link_valid(link_req_valid[LINK_DROP]),
    .link_handle(link_req_handle[LINK_DROP]),
    .link_grant(link_req_grant[LINK_DROP]),
    .link_resp_valid(link_resp_valid[LINK_DROP]),
    .link_resp_next(link_resp_next),
    .free_valid(free_req_valid[FREE_DROP]),
    .free_handle(free_req_handle[FREE_DROP]),
    .free_grant(free_req_grant[FREE_DROP])
  );

  // Issue the second cell's read in the clock a frame is launched, a clock ahead of the engine
  assign start_second = launch_cells > 8'd1;
  assign read_req_valid[0] = express_read_valid || (launch_express && start_second);
  assign read_req_handle[0] = launch_express ? launch_next : express_read_handle;
  assign read_req_valid[1] = preempt_read_valid || (launch_preempt && start_second);
  assign read_req_handle[1] = launch_preempt ? launch_next : preempt_read_handle;

  // Route staging and intake to the cell access
  assign link_req_valid[LINK_STAGE] = stage_link_valid;
  assign link_req_handle[LINK_STAGE] = stage_link_handle;
  assign read_req_valid[2] = stage_read_valid;
  assign read_req_handle[2] = stage_read_handle;
  assign free_req_valid[FREE_INTAKE] = intake_free_valid;
  assign free_req_handle[FREE_INTAKE] = intake_free_handle;
  assign intake_free_ready = free_req_grant[FREE_INTAKE];

  // Cell access
  kgw_egress_sched_cells u_cells (
    .clk(clk),
    .rst_n(rst_n),
    .link_req_valid(link_req_valid),
    .link_req_handle(link_req_handle),
    .link_req_grant(link_req_grant),
    .link_resp_valid(link_resp_valid),
    .link_resp_next(link_resp_next),
    .link_write_valid(intake_link_valid),
    .link_write_handle(intake_link_handle),
    .link_write_next(intake_link_next),
    .link_write_ready(intake_link_ready),
    .read_req_valid(read_req_valid),
    .read_req_handle(read_req_handle),
    .read_req_tc(stage_read_tc),
    .read_req_grant(read_req_grant),
    .read_resp_valid(read_resp_valid),
    .read_resp_tag(read_resp_tag),
    .read_resp_data(read_resp_data),
    .free_req_valid(free_req_valid),
    .free_req_handle(free_req_handle),
    .free_req_grant(free_req_grant),
    .buf_read_valid(buffer.read_valid),
    .buf_read_handle(buffer.read_handle),
    .buf_read_ready(buffer.read_ready),
    .buf_read_resp_valid(buffer.read_resp_valid),
    .buf_read_resp_data(buffer.read_resp_data),
    .buf_free_valid(buffer.free_valid),
    .buf_free_handle(buffer.free_handle),
    .buf_free_ready(buffer.free_ready),
    .reads_outstanding(reads_outstanding)
  );

  // Tie off the buffer ports this unit does not use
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

  // Send statistics, selection events first
  assign stat_load = (select_stat_valid || intake_stat_valid) && (!stat.valid || stat.ready);
  assign select_stat_ready = stat_load;
  assign intake_stat_ready = stat_load && !select_stat_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.valid <= 1'b0;
    end else if (stat_load) begin
      stat.valid <= 1'b1;
    end else if (stat.ready) begin
      stat.valid <= 1'b0;
    end
  end

  // Signal a tagged oversize drop with the first clock of its event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timestamp_drop_valid <= 1'b0;
    end else begin
      timestamp_drop_valid <= stat_load && (select_stat_valid ? select_stat_report : intake_stat_report);
    end
  end

  always_ff @(posedge clk) begin
    if (stat_load) begin
      timestamp_drop_tag <= select_stat_valid ? select_stat_tag : intake_stat_tag;
    end
  end

  // Hold the event while the collector stalls
  always_ff @(posedge clk) begin
    if (stat_load) begin
      stat.event_data <= select_stat_valid ? select_stat_event : intake_stat_event;
    end
  end

endmodule
