// Ethernet ingress checker

module kgw_eth_ingress_chk
  import kgw_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                operational,
  input logic [NUM_VCS-1:0]  fabric_valid,
  input logic                fabric_ready,
  input flit_t               fabric_flit,
  input logic                fabric_host_ready,
  input flit_t               fabric_host_flit,
  input logic                alloc_valid,
  input logic                alloc_ready,
  input account_t            alloc_account,
  input logic                write_valid,
  input logic                write_ready,
  input cell_t               write_handle,
  input logic                free_valid,
  input logic                free_ready,
  input cell_t               free_handle,
  input logic                express_valid,
  input logic                express_ready,
  input logic [SEQ_W-1:0]    express_sequence,
  input logic                preempt_valid,
  input logic                preempt_ready,
  input logic [SEQ_W-1:0]    preempt_sequence,
  input logic                stat_valid,
  input logic                stat_ready,
  input stat_event_t         stat_event,
  input logic                express_tready,
  input logic                preempt_tready,
  input logic                job_valid,
  input logic                job_ready,
  input logic                event_valid,
  input logic                event_ready,
  input logic                out_push,
  input logic                out_room,
  input logic                paused,
  input logic                pause_request,
  input logic                table_req_valid,
  input logic                table_req_ready,
  input logic                table_req_write,
  input logic                table_resp_valid,
  input logic                table_queue_valid,
  input logic                lookup_busy,
  input logic                meter_busy,
  input logic [1:0]          lookup_grant,
  input logic                meter_frame_grant,
  input logic [2:0]          express_stage_used,
  input logic [2:0]          preempt_stage_used,
  input logic [1:0]          context_write_valid,
  input logic [1:0]          context_head_writable
);

  // Offers hold until taken
  a_fabric_stable: assert property (@(posedge clk) disable iff (!rst_n)
    fabric_valid[VC_SCHEDULED] && !fabric_ready |=> fabric_valid[VC_SCHEDULED] && $stable(fabric_flit));
  a_alloc_stable: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && !alloc_ready |=> alloc_valid && $stable(alloc_account));
  a_write_stable: assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_ready |=> write_valid && $stable(write_handle));
  a_free_stable: assert property (@(posedge clk) disable iff (!rst_n)
    free_valid && !free_ready |=> free_valid && $stable(free_handle));
  a_express_stable: assert property (@(posedge clk) disable iff (!rst_n)
    express_valid && !express_ready |=> express_valid && $stable(express_sequence));
  a_preempt_stable: assert property (@(posedge clk) disable iff (!rst_n)
    preempt_valid && !preempt_ready |=> preempt_valid && $stable(preempt_sequence));
  a_stat_stable: assert property (@(posedge clk) disable iff (!rst_n)
    stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));

  // Nothing moves before init ends, and the best-effort lane stays idle
  a_idle_before_init: assert property (@(posedge clk) disable iff (!rst_n)
    !operational |-> !express_tready && !preempt_tready && !alloc_valid && fabric_valid == '0);
  a_host_stable: assert property (@(posedge clk) disable iff (!rst_n)
    fabric_valid[VC_BEST_EFFORT] && !fabric_host_ready |=> fabric_valid[VC_BEST_EFFORT] && $stable(fabric_host_flit));

  // Queues never overflow
  a_job_held: assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);
  a_event_held: assert property (@(posedge clk) disable iff (!rst_n) event_valid && !event_ready |=> event_valid);
  a_out_room: assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_room);
  a_express_stage: assert property (@(posedge clk) disable iff (!rst_n) express_stage_used <= 3'd4);
  a_preempt_stage: assert property (@(posedge clk) disable iff (!rst_n) preempt_stage_used <= 3'd4);

  // No frame lookup or charge during a commit, and paused within 64 clocks
  a_pause_holds: assert property (@(posedge clk) disable iff (!rst_n)
    pause_request |-> lookup_grant == '0 && !meter_frame_grant);
  a_paused_idle: assert property (@(posedge clk) disable iff (!rst_n) paused |-> !lookup_busy && !meter_busy);
  a_paused_held: assert property (@(posedge clk) disable iff (!rst_n) paused && pause_request |=> paused);

  // Time only the oldest unanswered rise of pause_request with a counter, because the simulator keeps
  // 64 sequence states for a ##[1:64] window and queries the assertion control for each every clock.
  // A paused in the clock of a rise answers older rises only, so that rise then starts its own count.
  logic pause_request_q;
  logic pause_open;
  logic [6:0] pause_clocks;

  always_ff @(posedge clk) begin
    pause_request_q <= pause_request;
    if (!rst_n) begin
      pause_open <= 1'b0;
      pause_clocks <= '0;
    end else if (pause_request && !pause_request_q && (!pause_open || paused)) begin
      pause_open <= 1'b1;
      pause_clocks <= 7'd1;
    end else if (paused || (pause_open && pause_clocks == 7'd64)) begin
      pause_open <= 1'b0;
    end else if (pause_open) begin
      pause_clocks <= pause_clocks + 1'b1;
    end
  end

  a_paused_bound: assert property (@(posedge clk) disable iff (!rst_n)
    pause_open && pause_clocks == 7'd64 |-> paused);

  // Writes are answered in the next clock, and no lookup starts while one waits to be applied
  a_write_answer: assert property (@(posedge clk) disable iff (!rst_n)
    table_req_valid && table_req_ready && table_req_write |=> table_resp_valid);
  a_queue_holds: assert property (@(posedge clk) disable iff (!rst_n)
    table_queue_valid |-> lookup_grant == '0 && !meter_frame_grant);

  // Each registered write request matches the head of its staging ring
  a_write_request_head: assert property (@(posedge clk) disable iff (!rst_n)
    context_write_valid == context_head_writable);

endmodule

bind kgw_eth_ingress kgw_eth_ingress_chk u_eth_ingress_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .fabric_valid(fabric.valid),
  .fabric_ready(fabric.ready[kgw_pkg::VC_SCHEDULED]),
  .fabric_flit(fabric.flit[kgw_pkg::VC_SCHEDULED]),
  .fabric_host_ready(fabric.ready[kgw_pkg::VC_BEST_EFFORT]),
  .fabric_host_flit(fabric.flit[kgw_pkg::VC_BEST_EFFORT]),
  .alloc_valid(buffer.alloc_valid),
  .alloc_ready(buffer.alloc_ready),
  .alloc_account(buffer.alloc_account),
  .write_valid(buffer.write_valid),
  .write_ready(buffer.write_ready),
  .write_handle(buffer.write_handle),
  .free_valid(buffer.free_valid),
  .free_ready(buffer.free_ready),
  .free_handle(buffer.free_handle),
  .express_valid(frer_express.req_valid),
  .express_ready(frer_express.req_ready),
  .express_sequence(frer_express.req_sequence),
  .preempt_valid(frer_preempt.req_valid),
  .preempt_ready(frer_preempt.req_ready),
  .preempt_sequence(frer_preempt.req_sequence),
  .stat_valid(stat.valid),
  .stat_ready(stat.ready),
  .stat_event(stat.event_data),
  .express_tready(rx_express_tready),
  .preempt_tready(rx_preempt_tready),
  .job_valid(job_valid),
  .job_ready(job_ready),
  .event_valid(event_valid),
  .event_ready(event_ready),
  .out_push(u_drain.issued),
  .out_room(u_drain.out_ready),
  .paused(tables.paused),
  .pause_request(tables.pause_request),
  .table_req_valid(tables.req_valid),
  .table_req_ready(tables.req_ready),
  .table_req_write(tables.req_write),
  .table_resp_valid(tables.resp_valid),
  .table_queue_valid(table_valid),
  .lookup_busy(lookup_busy),
  .meter_busy(meter_busy),
  .lookup_grant(lookup_valid & lookup_ready),
  .meter_frame_grant(meter_valid && meter_ready),
  .express_stage_used(g_context[0].u_rx.push_ptr - g_context[0].u_rx.pop_ptr),
  .preempt_stage_used(g_context[1].u_rx.push_ptr - g_context[1].u_rx.pop_ptr),
  .context_write_valid({g_context[1].u_rx.write_valid, g_context[0].u_rx.write_valid}),
  .context_head_writable({g_context[1].u_rx.pop_ptr != g_context[1].u_rx.alloc_ptr
                              && g_context[1].u_rx.pop_head.answered && g_context[1].u_rx.pop_head.ok,
                          g_context[0].u_rx.pop_ptr != g_context[0].u_rx.alloc_ptr
                              && g_context[0].u_rx.pop_head.answered && g_context[0].u_rx.pop_head.ok})
);
