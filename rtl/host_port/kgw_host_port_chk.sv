// Host port checker

module kgw_host_port_chk
  import kgw_pkg::*;
  import kgw_host_port_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                operational,
  input logic                host_in_tready,
  input logic                host_out_tvalid,
  input logic                host_out_tready,
  input logic [31:0]         host_out_tdata,
  input logic [3:0]          host_out_tkeep,
  input logic                host_out_tlast,
  input logic [NUM_VCS-1:0]  source_valid,
  input logic                source_ready,
  input flit_t               source_flit,
  input logic                sink_scheduled_valid,
  input logic                alloc_valid,
  input logic                alloc_ready,
  input logic                write_valid,
  input logic                write_ready,
  input cell_t               write_handle,
  input logic                ingress_free_valid,
  input logic                ingress_free_ready,
  input cell_t               ingress_free_handle,
  input logic                read_valid,
  input logic                read_ready,
  input cell_t               read_handle,
  input logic                egress_free_valid,
  input logic                egress_free_ready,
  input cell_t               egress_free_handle,
  input logic                stat_valid,
  input logic                stat_ready,
  input stat_event_t         stat_event,
  input logic                answer_push,
  input logic                answer_room,
  input logic                data_push,
  input logic                data_room,
  input logic                cell_done,
  input logic                cell_tail,
  input logic                report_valid,
  input logic [4:0]          report_status,
  input logic                report_interface,
  input ptp_time_t           report_time,
  input logic [$clog2(REPORT_DEPTH+1)-1:0] report_count
);

  // Offers hold until taken
  a_out_stable: assert property (@(posedge clk) disable iff (!rst_n)
    host_out_tvalid && !host_out_tready
    |=> host_out_tvalid && $stable({host_out_tdata, host_out_tkeep, host_out_tlast}));
  a_fabric_stable: assert property (@(posedge clk) disable iff (!rst_n)
    source_valid[VC_BEST_EFFORT] && !source_ready
    |=> source_valid[VC_BEST_EFFORT] && $stable(source_flit));
  a_alloc_stable: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && !alloc_ready |=> alloc_valid);
  a_write_stable: assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_ready |=> write_valid && $stable(write_handle));
  a_ingress_free_stable: assert property (@(posedge clk) disable iff (!rst_n)
    ingress_free_valid && !ingress_free_ready |=> ingress_free_valid && $stable(ingress_free_handle));
  a_read_stable: assert property (@(posedge clk) disable iff (!rst_n)
    read_valid && !read_ready |=> read_valid && $stable(read_handle));
  a_egress_free_stable: assert property (@(posedge clk) disable iff (!rst_n)
    egress_free_valid && !egress_free_ready |=> egress_free_valid && $stable(egress_free_handle));
  a_stat_stable: assert property (@(posedge clk) disable iff (!rst_n)
    stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));

  // Host frames use the best-effort lane only
  a_no_scheduled_out: assert property (@(posedge clk) disable iff (!rst_n) !source_valid[VC_SCHEDULED]);
  a_no_scheduled_in: assert property (@(posedge clk) disable iff (!rst_n) !sink_scheduled_valid);

  // Idle until the block is operational
  a_idle_in_reset: assert property (@(posedge clk) disable iff (!rst_n)
    !operational |-> !host_in_tready && !host_out_tvalid && source_valid == '0 && !alloc_valid
                     && !write_valid && !ingress_free_valid && !read_valid && !egress_free_valid
                     && !stat_valid);

  // Answer and cell queues never overflow
  a_answer_room: assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_room);
  a_data_room: assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_room);

  // Reports stay within the queue, and a drop report carries no time
  a_report_room: assert property (@(posedge clk) disable iff (!rst_n)
    report_count <= ($clog2(REPORT_DEPTH+1))'(REPORT_DEPTH));
  a_drop_report_format: assert property (@(posedge clk) disable iff (!rst_n)
    report_valid && report_status != '0 |-> !report_interface && report_time == '0);

  // The last word of a frame is in its tail cell
  a_tail_cell: assert property (@(posedge clk) disable iff (!rst_n)
    cell_done |-> cell_tail == host_out_tlast);

endmodule

bind kgw_host_port kgw_host_port_chk u_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .host_in_tready(host_in_tready),
  .host_out_tvalid(host_out_tvalid),
  .host_out_tready(host_out_tready),
  .host_out_tdata(host_out_tdata),
  .host_out_tkeep(host_out_tkeep),
  .host_out_tlast(host_out_tlast),
  .source_valid(fabric_out.valid),
  .source_ready(fabric_out.ready[kgw_pkg::VC_BEST_EFFORT]),
  .source_flit(fabric_out.flit[kgw_pkg::VC_BEST_EFFORT]),
  .sink_scheduled_valid(fabric_in.valid[kgw_pkg::VC_SCHEDULED]),
  .alloc_valid(ingress_buffer.alloc_valid),
  .alloc_ready(ingress_buffer.alloc_ready),
  .write_valid(ingress_buffer.write_valid),
  .write_ready(ingress_buffer.write_ready),
  .write_handle(ingress_buffer.write_handle),
  .ingress_free_valid(ingress_buffer.free_valid),
  .ingress_free_ready(ingress_buffer.free_ready),
  .ingress_free_handle(ingress_buffer.free_handle),
  .read_valid(egress_buffer.read_valid),
  .read_ready(egress_buffer.read_ready),
  .read_handle(egress_buffer.read_handle),
  .egress_free_valid(egress_buffer.free_valid),
  .egress_free_ready(egress_buffer.free_ready),
  .egress_free_handle(egress_buffer.free_handle),
  .stat_valid(stat.valid),
  .stat_ready(stat.ready),
  .stat_event(stat.event_data),
  .answer_push(ingress_buffer.alloc_resp_valid),
  .answer_room(u_ingress.u_answers.in_ready),
  .data_push(egress_buffer.read_resp_valid),
  .data_room(u_egress.u_data.in_ready),
  .cell_done(u_egress.cell_done),
  .cell_tail(u_egress.meta_head.tail),
  .report_valid(report_valid),
  .report_status(report.status),
  .report_interface(report.interface_preempt),
  .report_time(report.time_value),
  .report_count(report_count)
);
