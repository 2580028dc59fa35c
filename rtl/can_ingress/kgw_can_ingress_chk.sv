// CAN ingress checker

module kgw_can_ingress_chk
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  operational,
  input logic                                  init_done,

  // Receive handover
  input logic [NUM_CAN-1:0]                    can_rx_ready,

  // Fabric lanes
  input logic [NUM_VCS-1:0]                    fabric_valid,
  input logic [NUM_VCS-1:0]                    fabric_ready,
  input flit_t [NUM_VCS-1:0]                   fabric_flit,

  // Buffer manager port
  input logic                                  alloc_valid,
  input logic                                  alloc_ready,
  input account_t                              alloc_account,
  input logic                                  alloc_resp_valid,
  input logic                                  alloc_resp_ok,
  input cell_t                                 alloc_resp_handle,
  input logic                                  write_valid,
  input logic                                  write_ready,
  input cell_t                                 write_handle,
  input logic [CELL_BITS-1:0]                  write_data,
  input logic                                  free_valid,
  input logic                                  free_ready,
  input cell_t                                 free_handle,
  input logic                                  read_valid,
  input logic                                  link_write_valid,
  input logic                                  link_read_valid,

  // Statistics port
  input logic                                  stat_valid,
  input logic                                  stat_ready,
  input stat_event_t                           stat_event,

  // Intake buffers
  input logic [NUM_CAN-1:0]                    header_push,
  input logic [NUM_CAN-1:0]                    header_room,
  input logic [NUM_CAN-1:0][PAYLOAD_PTR_W-1:0] write_ptr,
  input logic [NUM_CAN-1:0][PAYLOAD_PTR_W-1:0] release_ptr,
  input logic [NUM_CAN-1:0][PAYLOAD_PTR_W-1:0] payload_level,
  input logic [NUM_CAN-1:0]                    read_enable,
  input logic [WORD_INDEX_W-1:0]               read_offset,
  input logic [NUM_CAN-1:0]                    release_valid,
  input logic [WORD_COUNT_W-1:0]               release_words,

  // Queues between the stages
  input logic                                  verdict_push,
  input logic                                  verdict_room,
  input logic                                  sched_push,
  input logic                                  sched_ready,
  input logic                                  be_push,
  input logic                                  be_ready,
  input logic                                  report_push,
  input logic                                  report_ready,
  input logic [NUM_CAN-1:0][PENDING_COUNT_W-1:0] malformed_pending,
  input logic [NUM_CAN-1:0][PENDING_COUNT_W-1:0] overflow_pending,

  // Record writer
  input logic                                  verdict_pop,
  // Only the fields that decide the copies are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input verdict_t                              verdict_head,
  /* verilator lint_on UNUSEDSIGNAL */
  input can_ch_t                               copy_channel,

  // Dispatch
  input logic [RULE_STAGES:1]                  frame_stage,
  input logic                                  table_issue,
  input logic                                  table_write,
  input logic                                  paused,
  input time_t                                 walk_time,

  // Bucket pipeline
  input logic                                  s4_valid,
  input time_t                                 s4_last_in,
  input logic                                  s7_valid,
  input logic                                  s7_write,
  input op_kind_e                              s7_kind,
  input logic [BUCKET_W-1:0]                   s7_bucket,
  input logic [TOKEN_W-1:0]                    s7_tokens_in,
  input logic [TOKEN_W-1:0]                    s7_tokens_out,
  input time_t                                 s7_last,
  input logic                                  bucket_init_write,
  input logic [BUCKET_W-1:0]                   bucket_init_addr,
  input bucket_t                               bucket_init_data
);

  // Receive ports refuse beats outside operation and take every beat during it
  a_rx_ready_off: assert property (@(posedge clk) !(operational && rst_n) |-> can_rx_ready == '0);
  a_rx_ready_on: assert property (@(posedge clk) operational && rst_n |-> can_rx_ready == '1);

  // Fabric lanes hold a flit until it is taken
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_lane
    a_flit_hold: assert property (@(posedge clk) disable iff (!rst_n)
      fabric_valid[vc] && !fabric_ready[vc] |=> fabric_valid[vc] && $stable(fabric_flit[vc]));
    // The first edge is skipped because the lanes hold their power-up state until reset takes hold.
    a_lane_idle: assert property (@(posedge clk) ##1 (operational || !fabric_valid[vc]));
  end

  // Buffer manager requests hold until taken, and only the used requests are raised
  a_alloc_hold: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && !alloc_ready |=> alloc_valid && $stable(alloc_account));
  a_write_hold: assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_ready |=> write_valid && $stable(write_handle) && $stable(write_data));
  a_free_hold: assert property (@(posedge clk) disable iff (!rst_n)
    free_valid && !free_ready |=> free_valid && $stable(free_handle));
  a_no_reads: assert property (@(posedge clk) disable iff (!rst_n)
    !read_valid && !link_write_valid && !link_read_valid);

  // Statistics events hold until taken
  a_stat_hold: assert property (@(posedge clk) disable iff (!rst_n)
    stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));

  // Intake queues never overflow, reads stay inside committed words
  for (genvar channel = 0; channel < NUM_CAN; channel++) begin : g_intake
    a_header_room: assert property (@(posedge clk) disable iff (!rst_n)
      header_push[channel] |-> header_room[channel]);
    a_payload_bound: assert property (@(posedge clk) disable iff (!rst_n)
      PAYLOAD_PTR_W'(write_ptr[channel] - release_ptr[channel]) <= PAYLOAD_PTR_W'(PAYLOAD_DEPTH));
    a_read_committed: assert property (@(posedge clk) disable iff (!rst_n)
      read_enable[channel] |-> PAYLOAD_PTR_W'(read_offset) < payload_level[channel]);
    a_release_committed: assert property (@(posedge clk) disable iff (!rst_n)
      release_valid[channel] |-> PAYLOAD_PTR_W'(release_words) <= payload_level[channel]);
    a_malformed_room: assert property (@(posedge clk) disable iff (!rst_n)
      malformed_pending[channel] != '1);
    a_overflow_room: assert property (@(posedge clk) disable iff (!rst_n)
      overflow_pending[channel] != '1);
  end

  // Queues between the stages never overflow
  a_verdict_room: assert property (@(posedge clk) disable iff (!rst_n)
    verdict_push |-> verdict_room);
  a_sched_room: assert property (@(posedge clk) disable iff (!rst_n) sched_push |-> sched_ready);
  a_be_room: assert property (@(posedge clk) disable iff (!rst_n) be_push |-> be_ready);
  a_report_room: assert property (@(posedge clk) disable iff (!rst_n) report_push |-> report_ready);

  // Table writes and the pause meet no frame in the rule stages
  a_write_alone: assert property (@(posedge clk) disable iff (!rst_n)
    table_issue && table_write |-> frame_stage == '0);
  a_paused_clean: assert property (@(posedge clk) disable iff (!rst_n)
    paused |-> frame_stage == '0);

  // Walker time never moves back
  logic [3:0] run_age;

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done) begin
      run_age <= '0;
    end else if (run_age != '1) begin
      run_age <= run_age + 1'b1;
    end
  end
  a_walk_time_monotonic: assert property (@(posedge clk) disable iff (!rst_n)
    run_age == '1 |-> time_reached(walk_time, $past(walk_time)));

  // Cell ownership: allocated until written into a flit or freed
  bit [NUM_CELLS-1:0] held;
  logic alloc_fire;
  logic write_fire;
  logic free_fire;
  logic [NUM_VCS-1:0] flit_fire;

  // Handshakes this clock
  always_comb begin
    alloc_fire = alloc_resp_valid && alloc_resp_ok;
    write_fire = write_valid && write_ready;
    free_fire = free_valid && free_ready;
    flit_fire = fabric_valid & fabric_ready;
  end

  a_alloc_fresh: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_fire |-> !held[alloc_resp_handle]);
  a_write_owned: assert property (@(posedge clk) disable iff (!rst_n)
    write_fire |-> held[write_handle]);
  a_free_owned: assert property (@(posedge clk) disable iff (!rst_n)
    free_fire |-> held[free_handle]);
  a_flit_owned_s: assert property (@(posedge clk) disable iff (!rst_n)
    flit_fire[VC_SCHEDULED] |-> held[fabric_flit[VC_SCHEDULED].handle]);
  a_flit_owned_be: assert property (@(posedge clk) disable iff (!rst_n)
    flit_fire[VC_BEST_EFFORT] |-> held[fabric_flit[VC_BEST_EFFORT].handle]);

  // Track the cells held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      bit [NUM_CELLS-1:0] next_held;
      next_held = held;
      if (free_fire) begin
        next_held[free_handle] = 1'b0;
      end
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (flit_fire[vc]) begin
          next_held[fabric_flit[vc].handle] = 1'b0;
        end
      end
      if (alloc_fire) begin
        next_held[alloc_resp_handle] = 1'b1;
      end
      held <= next_held;
    end
  end

  // One packet per destination copy of a frame, never to the own channel
  logic [NUM_CAN:0] copies_allowed;
  logic [NUM_CAN:0] copies_sent;

  a_own_channel: assert property (@(posedge clk) disable iff (!rst_n)
    verdict_pop |-> !verdict_head.forward[verdict_head.channel]);
  a_stream_copy_once: assert property (@(posedge clk) disable iff (!rst_n)
    sched_push |-> copies_allowed[NUM_CAN] && !copies_sent[NUM_CAN]);
  a_local_copy_once: assert property (@(posedge clk) disable iff (!rst_n)
    be_push |-> copies_allowed[copy_channel] && !copies_sent[copy_channel]);

  // Track the copies of the frame under way
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copies_allowed <= '0;
      copies_sent <= '0;
    end else if (verdict_pop) begin
      copies_allowed <= (verdict_head.reason == DROP_NONE)
          ? {verdict_head.stream_valid, verdict_head.forward} : '0;
      copies_sent <= '0;
    end else begin
      if (sched_push) begin
        copies_sent[NUM_CAN] <= 1'b1;
      end
      if (be_push) begin
        copies_sent[copy_channel] <= 1'b1;
      end
    end
  end

  // Packets: head first with the descriptor's cell count, tail on the last cell
  logic [NUM_VCS-1:0][1:0] flits_left;
  logic [NUM_VCS-1:0] in_packet;
  logic [NUM_VCS-1:0][RECORD_LEN_W-1:0] head_length;
  logic [NUM_VCS-1:0][1:0] head_cells;

  // Cell count from the head descriptor
  always_comb begin
    // Only the record length of each descriptor is checked
    /* verilator lint_off UNUSEDSIGNAL */
    desc_packer_t packer_desc;
    desc_can_egress_t egress_desc;
    /* verilator lint_on UNUSEDSIGNAL */
    packer_desc = desc_packer_t'(fabric_flit[VC_SCHEDULED].desc);
    egress_desc = desc_can_egress_t'(fabric_flit[VC_BEST_EFFORT].desc);
    head_length[VC_SCHEDULED] = packer_desc.length;
    head_length[VC_BEST_EFFORT] = egress_desc.length;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      head_cells[vc] = (head_length[vc] > 7'd64) ? 2'd3 : (head_length[vc] > 7'd32) ? 2'd2 : 2'd1;
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_packet
    a_endpoint: assert property (@(posedge clk) disable iff (!rst_n)
      fabric_valid[vc]
      |-> fabric_flit[vc].endpoint == ((vc == VC_SCHEDULED) ? SINK_PACKER : SINK_CAN_EGRESS));
    a_head_first: assert property (@(posedge clk) disable iff (!rst_n)
      fabric_valid[vc] |-> fabric_flit[vc].head == !in_packet[vc]);
    a_tail_count: assert property (@(posedge clk) disable iff (!rst_n)
      fabric_valid[vc] |-> fabric_flit[vc].tail
                           == (in_packet[vc] ? flits_left[vc] == 2'd1 : head_cells[vc] == 2'd1));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_packet[vc] <= 1'b0;
        flits_left[vc] <= '0;
      end else if (flit_fire[vc]) begin
        if (!in_packet[vc]) begin
          in_packet[vc] <= head_cells[vc] != 2'd1;
          flits_left[vc] <= head_cells[vc] - 1'b1;
        end else begin
          in_packet[vc] <= flits_left[vc] != 2'd1;
          flits_left[vc] <= flits_left[vc] - 1'b1;
        end
      end
    end
  end

  // Bucket pipeline: every update starts from the newest value of its bucket
  logic [TOKEN_W-1:0] shadow_tokens[NUM_BUCKETS];
  time_t shadow_last[NUM_BUCKETS];
  bit shadow_known[NUM_BUCKETS];
  logic s7_check;

  assign s7_check = s7_valid && s7_write && s7_kind != OP_WRITE && shadow_known[s7_bucket];

  a_forward_tokens: assert property (@(posedge clk) disable iff (!rst_n)
    s7_check |-> s7_tokens_in == shadow_tokens[s7_bucket]);
  a_forward_last: assert property (@(posedge clk) disable iff (!rst_n)
    s7_check |-> $past(s4_last_in, 3) == shadow_last[s7_bucket]);
  a_stage_valid: assert property (@(posedge clk) disable iff (!rst_n)
    s7_valid |-> $past(s4_valid, 3));

  // Mirror the bucket writes
  always_ff @(posedge clk) begin
    if (bucket_init_write) begin
      shadow_tokens[bucket_init_addr] <= bucket_init_data.tokens;
      shadow_last[bucket_init_addr] <= bucket_init_data.last;
      shadow_known[bucket_init_addr] <= 1'b1;
    end else if (rst_n && s7_valid && s7_write) begin
      shadow_tokens[s7_bucket] <= s7_tokens_out;
      shadow_last[s7_bucket] <= s7_last;
      shadow_known[s7_bucket] <= 1'b1;
    end
  end

endmodule

bind kgw_can_ingress kgw_can_ingress_chk u_can_ingress_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .init_done(init_done),
  .can_rx_ready(can_rx_ready),
  .fabric_valid(fabric.valid),
  .fabric_ready(fabric.ready),
  .fabric_flit(fabric.flit),
  .alloc_valid(buffer.alloc_valid),
  .alloc_ready(buffer.alloc_ready),
  .alloc_account(buffer.alloc_account),
  .alloc_resp_valid(buffer.alloc_resp_valid),
  .alloc_resp_ok(buffer.alloc_resp_ok),
  .alloc_resp_handle(buffer.alloc_resp_handle),
  .write_valid(buffer.write_valid),
  .write_ready(buffer.write_ready),
  .write_handle(buffer.write_handle),
  .write_data(buffer.write_data),
  .free_valid(buffer.free_valid),
  .free_ready(buffer.free_ready),
  .free_handle(buffer.free_handle),
  .read_valid(buffer.read_valid),
  .link_write_valid(buffer.link_write_valid),
  .link_read_valid(buffer.link_read_valid),
  .stat_valid(stat.valid),
  .stat_ready(stat.ready),
  .stat_event(stat.event_data),
  .header_push({
    g_intake[5].u_intake.push,
    g_intake[4].u_intake.push,
    g_intake[3].u_intake.push,
    g_intake[2].u_intake.push,
    g_intake[1].u_intake.push,
    g_intake[0].u_intake.push
  }),
  .header_room({
    g_intake[5].u_intake.header_room,
    g_intake[4].u_intake.header_room,
    g_intake[3].u_intake.header_room,
    g_intake[2].u_intake.header_room,
    g_intake[1].u_intake.header_room,
    g_intake[0].u_intake.header_room
  }),
  .write_ptr({
    g_intake[5].u_intake.write_ptr,
    g_intake[4].u_intake.write_ptr,
    g_intake[3].u_intake.write_ptr,
    g_intake[2].u_intake.write_ptr,
    g_intake[1].u_intake.write_ptr,
    g_intake[0].u_intake.write_ptr
  }),
  .release_ptr({
    g_intake[5].u_intake.release_ptr,
    g_intake[4].u_intake.release_ptr,
    g_intake[3].u_intake.release_ptr,
    g_intake[2].u_intake.release_ptr,
    g_intake[1].u_intake.release_ptr,
    g_intake[0].u_intake.release_ptr
  }),
  .payload_level(payload_level),
  .read_enable(read_enable),
  .read_offset(read_offset),
  .release_valid(release_valid),
  .release_words(release_words),
  .verdict_push(verdict_push),
  .verdict_room(u_writer.head_ready),
  .sched_push(sched_push),
  .sched_ready(sched_ready),
  .be_push(be_push),
  .be_ready(be_ready),
  .report_push(report_push),
  .report_ready(report_ready),
  .malformed_pending(u_stats.malformed_pending),
  .overflow_pending(u_stats.overflow_pending),
  .verdict_pop(verdict_pop),
  .verdict_head(u_writer.head),
  .copy_channel(u_writer.copy_channel),
  .frame_stage(u_dispatch.frame_stage),
  .table_issue(table_issue),
  .table_write(table_write),
  .paused(tables.paused),
  .walk_time(u_dispatch.walk_time),
  .s4_valid(u_policer.s4.op.valid),
  .s4_last_in(u_policer.s4_last_in),
  .s7_valid(u_policer.s7.op.valid),
  .s7_write(u_policer.s7_write),
  .s7_kind(u_policer.s7.op.kind),
  .s7_bucket(u_policer.s7.bucket),
  .s7_tokens_in(u_policer.s7_tokens_in),
  .s7_tokens_out(u_policer.s7_tokens_out),
  .s7_last(u_policer.s7_last),
  .bucket_init_write(init_active && u_policer.bucket_wr_en),
  .bucket_init_addr(u_policer.bucket_wr_addr),
  .bucket_init_data(u_policer.bucket_wdata)
);
