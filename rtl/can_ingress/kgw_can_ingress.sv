// CAN ingress

module kgw_can_ingress
  import kgw_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic operational,
  output logic init_done,
  kgw_csr_if.unit csr,
  kgw_table_if.unit tables,
  kgw_stat_if.reporter stat,
  kgw_time_if.sink time_bus,
  kgw_fabric_src_if.producer fabric,
  kgw_buf_if.client buffer,
  input  logic [NUM_CAN-1:0]               can_rx_valid,
  output logic [NUM_CAN-1:0]               can_rx_ready,
  input  logic [NUM_CAN-1:0]               can_rx_first,
  input  logic [NUM_CAN-1:0]               can_rx_last,
  input  logic [NUM_CAN-1:0][31:0]         can_rx_data,
  input  logic [NUM_CAN-1:0][CAN_ID_W-1:0] can_rx_id,
  input  logic [NUM_CAN-1:0]               can_rx_ide,
  input  logic [NUM_CAN-1:0]               can_rx_fdf,
  input  logic [NUM_CAN-1:0]               can_rx_brs,
  input  logic [NUM_CAN-1:0]               can_rx_esi,
  input  logic [NUM_CAN-1:0][DLC_W-1:0]    can_rx_dlc,
  input  logic [NUM_CAN-1:0][31:0]         can_rx_timestamp
);

  import kgw_can_ingress_pkg::*;

  time_t now;
  logic init_active;
  logic [SLOT_W-1:0] init_slot;
  logic [NUM_CAN-1:0] channel_enable;

  // Intake
  logic [NUM_CAN-1:0] beat_valid;
  can_header_t [NUM_CAN-1:0] beat_header;
  logic [NUM_CAN-1:0] frame_valid;
  intake_frame_t [NUM_CAN-1:0] frame_data;
  logic [NUM_CAN-1:0] frame_pop;
  time_t [NUM_CAN-1:0] floor_times;
  logic [NUM_CAN-1:0] read_enable;
  logic [WORD_INDEX_W-1:0] read_offset;
  logic [NUM_CAN-1:0][31:0] read_data;
  logic [NUM_CAN-1:0] release_valid;
  logic [WORD_COUNT_W-1:0] release_words;
  logic [NUM_CAN-1:0][1:0] malformed_count;
  logic [NUM_CAN-1:0] overflow;
  logic [NUM_CAN-1:0][HEADER_COUNT_W-1:0] header_level;
  logic [NUM_CAN-1:0][PAYLOAD_PTR_W-1:0] payload_level;

  // Pipeline
  logic table_valid;
  logic table_write;
  target_e table_target;
  logic [BUCKET_W-1:0] table_index;
  logic table_issue;
  logic [TABLE_DATA_W-1:0] write_entry;
  op_t s1_op;
  logic [NUM_WAYS-1:0][SLOT_W-1:0] s1_slot;
  op_t s3_op;
  action_t s3_action;
  logic [BUCKET_W-1:0] s3_bucket;
  logic s3_bucket_op;
  logic s3_has_dest;
  logic [NUM_CAN-1:0] s3_forward;
  logic s3_entry_read;
  logic [TABLE_DATA_W-1:0] s3_read_entry;
  logic s4_profile_read;
  logic [TABLE_DATA_W-1:0] s4_read_entry;
  logic s8_table_done;
  logic verdict_push;
  verdict_t verdict_data;
  logic verdict_pop;
  logic [OCCUPANCY_W-1:0] verdict_level;

  // Writer to sender and statistics
  logic sched_push;
  logic sched_ready;
  logic be_push;
  logic be_ready;
  packet_t packet;
  logic [NUM_VCS-1:0][2:0] list_level;
  logic [2:0] report_level;
  logic report_push;
  logic report_ready;
  report_t report;

  assign now = time_bus.monotonic_ns;

  // The controllers see ready whenever the block runs
  assign can_rx_ready = (operational && rst_n) ? '1 : '0;
  assign beat_valid = can_rx_valid & can_rx_ready;

  // Gather the header fields of each channel
  always_comb begin
    for (int channel = 0; channel < NUM_CAN; channel++) begin
      beat_header[channel].id = can_rx_id[channel];
      beat_header[channel].ide = can_rx_ide[channel];
      beat_header[channel].fdf = can_rx_fdf[channel];
      beat_header[channel].brs = can_rx_brs[channel];
      beat_header[channel].esi = can_rx_esi[channel];
      beat_header[channel].dlc = can_rx_dlc[channel];
    end
  end

  // Init sweep over the way slots, the profiles and the masked and default buckets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_slot <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_slot <= init_slot + 1'b1;
      init_done <= init_slot == SLOT_W'(INIT_CLOCKS - 1);
    end
  end

  assign init_active = !init_done;

  for (genvar channel = 0; channel < NUM_CAN; channel++) begin : g_intake
    kgw_can_ingress_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .enable(channel_enable[channel]),
      .now(now),
      .beat_valid(beat_valid[channel]),
      .beat_first(can_rx_first[channel]),
      .beat_last(can_rx_last[channel]),
      .beat_data(can_rx_data[channel]),
      .beat_header(beat_header[channel]),
      .beat_timestamp(can_rx_timestamp[channel]),
      .frame_valid(frame_valid[channel]),
      .frame_pop(frame_pop[channel]),
      .frame_data(frame_data[channel]),
      .read_enable(read_enable[channel]),
      .read_offset(read_offset),
      .read_data(read_data[channel]),
      .release_valid(release_valid[channel]),
      .release_words(release_words),
      .malformed_count(malformed_count[channel]),
      .overflow(overflow[channel]),
      .floor_time(floor_times[channel]),
      .header_level(header_level[channel]),
      .payload_level(payload_level[channel])
    );
  end

  kgw_can_ingress_dispatch u_dispatch (
    .clk(clk),
    .rst_n(rst_n),
    .run(init_done),
    .now(now),
    .frame_valid(frame_valid),
    .frame_data(frame_data),
    .frame_pop(frame_pop),
    .floor_times(floor_times),
    .table_valid(table_valid),
    .table_write(table_write),
    .table_target(table_target),
    .table_index(table_index),
    .table_issue(table_issue),
    .pause_request(tables.pause_request),
    .paused(tables.paused),
    .verdict_pop(verdict_pop),
    .issue_op(s1_op),
    .issue_slot(s1_slot)
  );

  kgw_can_ingress_table_port u_table_port (
    .clk(clk),
    .rst_n(rst_n),
    .run(init_done),
    .req_valid(tables.req_valid),
    .req_ready(tables.req_ready),
    .req_write(tables.req_write),
    .req_table(tables.req_table),
    .req_index(tables.req_index),
    .req_data(tables.req_data),
    .resp_valid(tables.resp_valid),
    .resp_error(tables.resp_error),
    .resp_data(tables.resp_data),
    .table_valid(table_valid),
    .table_write(table_write),
    .table_target(table_target),
    .table_index(table_index),
    .table_issue(table_issue),
    .write_entry(write_entry),
    .s3_entry_read(s3_entry_read),
    .s3_read_entry(s3_read_entry),
    .s4_profile_read(s4_profile_read),
    .s4_read_entry(s4_read_entry),
    .s8_table_done(s8_table_done)
  );

  kgw_can_ingress_classify u_classify (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .init_slot(init_slot),
    .s1_op(s1_op),
    .s1_slot(s1_slot),
    .write_entry(write_entry),
    .s3_op(s3_op),
    .s3_action(s3_action),
    .s3_bucket(s3_bucket),
    .s3_bucket_op(s3_bucket_op),
    .s3_has_dest(s3_has_dest),
    .s3_forward(s3_forward),
    .s3_entry_read(s3_entry_read),
    .s3_read_entry(s3_read_entry)
  );

  kgw_can_ingress_policer u_policer (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(init_active),
    .init_slot(init_slot),
    .now(now),
    .s3_op(s3_op),
    .s3_action(s3_action),
    .s3_bucket(s3_bucket),
    .s3_bucket_op(s3_bucket_op),
    .s3_has_dest(s3_has_dest),
    .s3_forward(s3_forward),
    .write_entry(write_entry),
    .s4_profile_read(s4_profile_read),
    .s4_read_entry(s4_read_entry),
    .s8_table_done(s8_table_done),
    .verdict_push(verdict_push),
    .verdict_data(verdict_data)
  );

  kgw_can_ingress_writer u_writer (
    .clk(clk),
    .rst_n(rst_n),
    .verdict_push(verdict_push),
    .verdict_data(verdict_data),
    .verdict_pop(verdict_pop),
    .verdict_level(verdict_level),
    .read_enable(read_enable),
    .read_offset(read_offset),
    .read_data(read_data),
    .release_valid(release_valid),
    .release_words(release_words),
    .buffer(buffer),
    .sched_push(sched_push),
    .sched_ready(sched_ready),
    .be_push(be_push),
    .be_ready(be_ready),
    .packet(packet),
    .report_push(report_push),
    .report_ready(report_ready),
    .report(report)
  );

  kgw_can_ingress_sender u_sender (
    .clk(clk),
    .rst_n(rst_n),
    .sched_push(sched_push),
    .sched_ready(sched_ready),
    .be_push(be_push),
    .be_ready(be_ready),
    .packet(packet),
    .list_level(list_level),
    .fabric(fabric)
  );

  kgw_can_ingress_stats u_stats (
    .clk(clk),
    .rst_n(rst_n),
    .report_push(report_push),
    .report_ready(report_ready),
    .report(report),
    .report_level(report_level),
    .malformed_count(malformed_count),
    .overflow(overflow),
    .stat(stat)
  );

  kgw_can_ingress_csr u_csr (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(csr.req_valid),
    .req_ready(csr.req_ready),
    .req_write(csr.req_write),
    .req_addr(csr.req_addr),
    .req_wdata(csr.req_wdata),
    .resp_valid(csr.resp_valid),
    .resp_error(csr.resp_error),
    .resp_rdata(csr.resp_rdata),
    .channel_enable(channel_enable),
    .init_done(init_done),
    .paused(tables.paused),
    .verdict_level(verdict_level),
    .list_level(list_level),
    .report_level(report_level),
    .header_level(header_level),
    .payload_level(payload_level)
  );

endmodule
