// Unpacker checker

module kgw_unpacker_chk
  import kgw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 operational,
    input logic                 init_done,
    input logic [NUM_VCS-1:0]   fabric_in_ready,
    input logic [NUM_VCS-1:0]   fabric_out_valid,
    input logic                 fabric_out_ready,
    input flit_t                fabric_out_flit,
    input logic                 alloc_valid,
    input logic                 alloc_ready,
    input account_t             alloc_account,
    input logic                 write_valid,
    input logic                 write_ready,
    input cell_t                write_handle,
    input logic                 read_valid,
    input logic                 read_ready,
    input cell_t                read_handle,
    input logic                 free_valid,
    input logic                 free_ready,
    input cell_t                free_handle,
    input logic                 stat_valid,
    input logic                 stat_ready,
    input stat_event_t          stat_event,
    input logic                 csr_req_valid,
    input logic                 csr_req_ready,
    input logic                 csr_resp_valid,
    input logic                 table_req_valid,
    input logic                 table_req_ready,
    input logic                 table_resp_valid,
    input logic                 pause_request,
    input logic                 paused,
    input logic                 stream_fifo_in_ready,
    input logic                 stream_read_resp_valid,
    input logic                 pending_in_ready,
    input logic                 answer_in_ready,
    input logic                 answer_push,
    input logic                 send_in_ready,
    input logic                 send_in_valid
);

  // Sweep ends within the block budget
  // Time only the oldest open rise of rst_n with a counter, because the simulator keeps a window of
  // 2,112 clocks for the sequence form and copies it every clock. A later rise is answered by the same
  // init_done. The count is not cleared by reset, as the sequence form has no disable, so it starts
  // from an initial value, which needs a plain always block rather than always_ff.
  localparam int SWEEP_W = $clog2(INIT_SWEEP_CYCLES + 1);

  logic rst_n_q;
  logic sweep_open;
  logic [SWEEP_W-1:0] sweep_clocks;

  initial sweep_open = 1'b0;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (init_done || (sweep_open && sweep_clocks == SWEEP_W'(INIT_SWEEP_CYCLES))) begin
      sweep_open <= 1'b0;
    end else if (!sweep_open && rst_n && !rst_n_q) begin
      sweep_open <= 1'b1;
      sweep_clocks <= SWEEP_W'(1);
    end else if (sweep_open) begin
      sweep_clocks <= sweep_clocks + 1'b1;
    end
  end

  a_sweep_bound: assert property (@(posedge clk)
    sweep_open && sweep_clocks == SWEEP_W'(INIT_SWEEP_CYCLES) |-> init_done);

  // Ports stay idle until the block is operational
  a_in_idle: assert property (@(posedge clk) disable iff (!rst_n) |fabric_in_ready |-> operational);
  a_csr_idle: assert property (@(posedge clk) disable iff (!rst_n) csr_req_ready |-> operational);
  a_out_lane: assert property (@(posedge clk) disable iff (!rst_n) !fabric_out_valid[VC_BEST_EFFORT] && !fabric_in_ready[VC_BEST_EFFORT]);

  // Held requests stay unchanged
  a_flit_stable: assert property (@(posedge clk) disable iff (!rst_n)
    fabric_out_valid[VC_SCHEDULED] && !fabric_out_ready |=> fabric_out_valid[VC_SCHEDULED] && $stable(fabric_out_flit));
  a_alloc_stable: assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid && !alloc_ready |=> alloc_valid && $stable(alloc_account));
  a_write_stable: assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && !write_ready |=> write_valid && $stable(write_handle));
  a_read_stable: assert property (@(posedge clk) disable iff (!rst_n)
    read_valid && !read_ready |=> read_valid && $stable(read_handle));
  a_free_stable: assert property (@(posedge clk) disable iff (!rst_n)
    free_valid && !free_ready |=> free_valid && $stable(free_handle));
  a_stat_stable: assert property (@(posedge clk) disable iff (!rst_n)
    stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));

  // Flits leave for CAN egress only
  a_flit_sink: assert property (@(posedge clk) disable iff (!rst_n)
    fabric_out_valid[VC_SCHEDULED] |-> fabric_out_flit.endpoint == SINK_CAN_EGRESS);

  // Internal queues never overflow
  a_stream_fifo: assert property (@(posedge clk) disable iff (!rst_n) stream_read_resp_valid |-> stream_fifo_in_ready);
  a_pending_fifo: assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_ready |-> pending_in_ready);
  a_answer_fifo: assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_in_ready);
  a_send_fifo: assert property (@(posedge clk) disable iff (!rst_n) send_in_valid |-> send_in_ready);

  // Answers follow accepted requests
  a_csr_answer: assert property (@(posedge clk) disable iff (!rst_n) csr_req_valid && csr_req_ready |=> csr_resp_valid);
  a_table_answer: assert property (@(posedge clk) disable iff (!rst_n) table_req_valid && table_req_ready |=> table_resp_valid);

  // Commit pause is reached in time
  // Time only the oldest unanswered rise of pause_request with a counter, because the simulator keeps
  // 64 sequence states for a ##[0:64] window and queries the assertion control for each every clock.
  // A later rise has a later deadline and is answered by the same paused, so the failing clock is the same.
  logic pause_request_q;
  logic pause_open;
  logic [6:0] pause_clocks;

  always_ff @(posedge clk) begin
    pause_request_q <= pause_request;
    if (!rst_n) begin
      pause_open <= 1'b0;
      pause_clocks <= '0;
    end else if (paused || (pause_open && pause_clocks == 7'd64)) begin
      pause_open <= 1'b0;
    end else if (!pause_open && pause_request && !pause_request_q) begin
      pause_open <= 1'b1;
      pause_clocks <= 7'd1;
    end else if (pause_open) begin
      pause_clocks <= pause_clocks + 1'b1;
    end
  end

  a_pause_bound: assert property (@(posedge clk) disable iff (!rst_n)
    pause_open && pause_clocks == 7'd64 |-> paused);

endmodule

bind kgw_unpacker kgw_unpacker_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .fabric_in_ready(fabric_in.ready),
    .fabric_out_valid(fabric_out.valid),
    .fabric_out_ready(fabric_out.ready[kgw_pkg::VC_SCHEDULED]),
    .fabric_out_flit(fabric_out.flit[VC_SCHEDULED]),
    .alloc_valid(buffer.alloc_valid),
    .alloc_ready(buffer.alloc_ready),
    .alloc_account(buffer.alloc_account),
    .write_valid(buffer.write_valid),
    .write_ready(buffer.write_ready),
    .write_handle(buffer.write_handle),
    .read_valid(buffer.read_valid),
    .read_ready(buffer.read_ready),
    .read_handle(buffer.read_handle),
    .free_valid(buffer.free_valid),
    .free_ready(buffer.free_ready),
    .free_handle(buffer.free_handle),
    .stat_valid(stat.valid),
    .stat_ready(stat.ready),
    .stat_event(stat.event_data),
    .csr_req_valid(csr.req_valid),
    .csr_req_ready(csr.req_ready),
    .csr_resp_valid(csr.resp_valid),
    .table_req_valid(tables.req_valid),
    .table_req_ready(tables.req_ready),
    .table_resp_valid(tables.resp_valid),
    .pause_request(tables.pause_request),
    .paused(tables.paused),
    .stream_fifo_in_ready(u_stream.fifo_in_ready),
    .stream_read_resp_valid(buffer.read_resp_valid),
    .pending_in_ready(u_fanout.pending_in_ready),
    .answer_in_ready(u_fanout.answer_in_ready),
    .answer_push(buffer.alloc_resp_valid),
    .send_in_ready(u_fanout.send_in_ready),
    .send_in_valid(u_fanout.send_in_valid)
);
