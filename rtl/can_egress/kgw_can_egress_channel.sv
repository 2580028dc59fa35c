// CAN egress channel

module kgw_can_egress_channel
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     operational,
  input  logic                     enable,
  input  time_t                    now,
  input  time_t                    now_ahead,
  input  logic [BACKLOG_W-1:0]     limit,

  input  logic                     arrive_valid,
  input  frame_t                   arrive_frame,
  output logic                     arrive_ready,

  output logic                     drop_valid,
  output logic [1:0]               drop_count,
  output cell_t [FRAME_CELLS-1:0]  drop_cells,
  input  logic                     drop_ready,

  output logic                     release_valid,
  output logic [1:0]               release_count,
  output cell_t [FRAME_CELLS-1:0]  release_cells,
  input  logic                     release_ready,

  output logic                     read_request_valid,
  output cell_t                    read_request_handle,
  output logic [1:0]               read_request_slot,
  input  logic                     read_request_accept,
  output logic                     header_request_valid,
  output cell_t                    header_request_handle,
  input  logic                     header_request_accept,
  input  logic                     read_data_valid,
  input  logic [1:0]               read_data_slot,
  input  logic [CELL_BITS-1:0]     read_data,

  output logic                     link_request_valid,
  output cell_t                    link_request_handle,
  input  logic                     link_request_accept,
  input  logic                     link_data_valid,
  input  cell_t                    link_data,

  output logic                     job_valid,
  output cell_t                    job_handle,
  output cell_t                    job_next,
  input  logic                     job_ack,

  output logic                     tx_valid,
  input  logic                     tx_ready,
  output logic                     tx_first,
  output logic                     tx_last,
  output logic [31:0]              tx_data,
  output can_header_t              tx_header,
  output logic [TX_TAG_W-1:0]      tx_tag,
  input  logic                     tx_status_valid,
  input  logic [TX_TAG_W-1:0]      tx_status_tag,
  input  logic                     tx_status_done,
  output logic                     tx_abort_request,

  output logic                     event_frame_out,
  output logic                     event_abort,
  output logic                     event_stale,
  output logic                     event_queue_full,
  output logic [QUEUED_W-1:0]      queued,
  output logic [BACKLOG_W-1:0]     backlog_count,
  output logic [LISTS_W-1:0]       lists_used,
  output logic [1:0]               handover_state,
  output logic [TX_TAG_W-1:0]      next_tag
);

  localparam logic [1:0] HEADER_SLOT = 2'd3;

  // Operation pipeline
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  op_e s1_op_q;
  op_e s2_op_q;
  op_e s3_op_q;
  op_e s4_op_q;
  frame_t s1_frame_q;
  frame_t s2_frame_q;
  frame_t s3_frame_q;
  frame_t s4_frame_q;
  logic s4_to_backlog_q;
  logic s4_giveback_q;
  logic s4_refill_q;
  logic s4_due_q;
  logic s4_filtered_q;
  logic reroute;
  logic applied_last_q;

  // Queue and backlog links
  time_t merged_launch;
  logic remove_pending;
  logic remove_go;
  time_t earliest_launch;
  logic earliest_soon;
  logic victim_found;
  frame_t victim_frame;
  logic filter_hit;
  time_t filter_launch;
  logic join_accept;
  logic ready_valid;
  frame_t ready_frame;
  logic job_busy;

  logic idle_all;
  logic stall;
  logic pipe_free;
  logic refill_wanted;
  logic giveback_wanted;
  logic giveback_go;
  logic refill_go;
  logic arrive_go;
  logic apply;
  logic apply_queue;
  logic apply_join;
  logic apply_giveback;
  logic apply_pop;
  logic apply_drop;
  logic to_backlog;
  logic use_filter;
  logic final_due;
  time_t final_launch;
  logic launch_from_filter;

  // Choose the next operation
  assign idle_all = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q;
  assign stall = s4_valid_q && s4_to_backlog_q && (job_busy || drop_valid);
  assign pipe_free = !s1_valid_q && !s2_valid_q && !s3_valid_q && !stall && !reroute;
  assign refill_wanted = ready_valid && (queued != QUEUED_W'(QUEUE_DEPTH));
  // Hold the exchange while the backlog count is at its largest value, because a given-back entry
  // counts before the refill that follows it and the count would wrap at a limit of 255.
  assign giveback_wanted = ready_valid && (queued == QUEUED_W'(QUEUE_DEPTH)) && earliest_soon
                           && (lists_used != LISTS_W'(LIST_COUNT)) && (backlog_count != '1) && victim_found;

  assign remove_go = operational && remove_pending && idle_all;
  assign giveback_go = operational && !remove_pending && idle_all && !applied_last_q && giveback_wanted;
  assign refill_go = operational && !remove_pending && idle_all && refill_wanted;
  assign arrive_ready = operational && pipe_free && !remove_pending && !refill_wanted && !giveback_wanted;
  assign arrive_go = arrive_valid && arrive_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      applied_last_q <= 1'b0;
    end else begin
      s1_valid_q <= giveback_go || refill_go || arrive_go;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      if (s3_valid_q) begin
        s4_valid_q <= 1'b1;
      end else if (!stall && !reroute) begin
        s4_valid_q <= 1'b0;
      end
      applied_last_q <= apply;
    end
  end

  // Carry the frame down the pipeline
  always_ff @(posedge clk) begin
    if (giveback_go) begin
      s1_op_q <= OP_GIVEBACK;
      s1_frame_q <= victim_frame;
    end else if (refill_go) begin
      s1_op_q <= OP_REFILL;
      s1_frame_q <= ready_frame;
    end else begin
      s1_op_q <= OP_ARRIVE;
      s1_frame_q <= arrive_frame;
    end
    s2_op_q <= s1_op_q;
    s2_frame_q <= s1_frame_q;
    s3_op_q <= s2_op_q;
    s3_frame_q <= s2_frame_q;
    if (s2_op_q != OP_GIVEBACK) begin
      s3_frame_q.launch <= merged_launch;
    end
    if (s3_valid_q) begin
      s4_op_q <= s3_op_q;
      s4_giveback_q <= s3_op_q == OP_GIVEBACK;
      s4_refill_q <= s3_op_q == OP_REFILL;
      s4_frame_q <= s3_frame_q;
      s4_frame_q.launch <= final_launch;
      s4_to_backlog_q <= to_backlog;
      s4_filtered_q <= use_filter;
      s4_due_q <= final_due;
    end else if (reroute) begin
      s4_to_backlog_q <= 1'b0;
    end
  end

  // Test time_reached with the upper half of the difference formed for both borrows. This halves
  // the borrow chain ahead of the launch select.
  function automatic logic reached_split(input time_t now_time, input time_t target);
    localparam int unsigned LOW_W = TIME_W / 2;
    logic [LOW_W:0] low;
    logic [TIME_W-LOW_W-1:0] high_plain;
    logic [TIME_W-LOW_W-1:0] high_borrowed;
    low = {1'b0, now_time[LOW_W-1:0]} - {1'b0, target[LOW_W-1:0]};
    high_plain = now_time[TIME_W-1:LOW_W] - target[TIME_W-1:LOW_W];
    high_borrowed = now_time[TIME_W-1:LOW_W] - target[TIME_W-1:LOW_W] - 1'b1;
    return low[LOW_W] ? !high_borrowed[TIME_W-LOW_W-1] : !high_plain[TIME_W-LOW_W-1];
  endfunction

  // Route an arriving frame and apply the filter's launch
  always_comb begin
    unique case (s3_op_q)
      OP_REFILL: to_backlog = 1'b0;
      OP_GIVEBACK: to_backlog = 1'b1;
      default: to_backlog = (queued == QUEUED_W'(QUEUE_DEPTH)) || (backlog_count != '0);
    endcase
    use_filter = s3_op_q == OP_ARRIVE && to_backlog && filter_hit;
    launch_from_filter = use_filter && !reached_split(s3_frame_q.launch, filter_launch);
    final_launch = launch_from_filter ? filter_launch : s3_frame_q.launch;
    final_due = time_reached(now, s3_frame_q.launch) && (!use_filter || time_reached(now, filter_launch));
  end

  // Apply the operation
  // A frame that finds no room in the backlog takes a free queue entry one clock later, unless the
  // filter holds it behind frames of its hash.
  assign apply_join = s4_valid_q && !stall && s4_op_q == OP_ARRIVE && s4_to_backlog_q;
  assign reroute = apply_join && !join_accept && (queued != QUEUED_W'(QUEUE_DEPTH)) && !s4_filtered_q;
  assign apply = s4_valid_q && !stall && !reroute;
  assign apply_queue = s4_valid_q && !stall && !s4_to_backlog_q;
  // Decode a refill and a give-back from their registered flags, because neither is ever rerouted and
  // a refill never stalls. This keeps the join's limit and list compares off the list select.
  assign apply_pop = s4_valid_q && s4_refill_q;
  assign apply_giveback = s4_valid_q && s4_giveback_q && !stall;
  assign apply_drop = apply_join && !join_accept && !reroute;

  kgw_can_egress_queue u_queue (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .enable(enable),
    .now(now),
    .probe_valid(s1_valid_q && s1_op_q != OP_GIVEBACK),
    .probe_key(id_key(s1_frame_q.header.id, s1_frame_q.header.ide)),
    .probe_launch(s2_frame_q.launch),
    .probe_merged_launch(merged_launch),
    .insert_valid(apply_queue),
    .insert_frame(s4_frame_q),
    .queued(queued),
    .remove_pending(remove_pending),
    .remove_go(remove_go),
    .release_valid(release_valid),
    .release_count(release_count),
    .release_cells(release_cells),
    .release_ready(release_ready),
    .earliest_launch(earliest_launch),
    .victim_found(victim_found),
    .victim_frame(victim_frame),
    .victim_take(giveback_go),
    .read_request_valid(read_request_valid),
    .read_request_handle(read_request_handle),
    .read_request_slot(read_request_slot),
    .read_request_accept(read_request_accept),
    .read_data_valid(read_data_valid && read_data_slot != HEADER_SLOT),
    .read_data_slot(read_data_slot),
    .read_data(read_data),
    .tx_valid(tx_valid),
    .tx_ready(tx_ready),
    .tx_first(tx_first),
    .tx_last(tx_last),
    .tx_data(tx_data),
    .tx_header(tx_header),
    .tx_tag(tx_tag),
    .tx_status_valid(tx_status_valid),
    .tx_status_tag(tx_status_tag),
    .tx_status_done(tx_status_done),
    .tx_abort_request(tx_abort_request),
    .event_frame_out(event_frame_out),
    .event_abort(event_abort),
    .event_stale(event_stale),
    .handover_state(handover_state),
    .next_tag(next_tag)
  );

  kgw_can_egress_backlog u_backlog (
    .clk(clk),
    .rst_n(rst_n),
    .now(now),
    .now_ahead(now_ahead),
    .limit(limit),
    .probe_valid(s1_valid_q),
    .probe_key(id_key(s1_frame_q.header.id, s1_frame_q.header.ide)),
    .filter_hit(filter_hit),
    .filter_launch(filter_launch),
    .early_valid(s3_valid_q),
    .early_launch(s3_frame_q.launch),
    .early_from_filter(launch_from_filter),
    .join_pending(s4_valid_q && s4_op_q == OP_ARRIVE && s4_to_backlog_q),
    .join_valid(apply_join),
    .join_due(s4_due_q),
    .join_accept(join_accept),
    .giveback_staged(s4_valid_q && s4_giveback_q),
    .giveback_valid(apply_giveback),
    .stage_frame(s4_frame_q),
    .pop_valid(apply_pop),
    .backlog_count(backlog_count),
    .lists_used(lists_used),
    .earliest_soon(earliest_soon),
    .earliest_launch(earliest_launch),
    .ready_valid(ready_valid),
    .ready_frame(ready_frame),
    .job_busy(job_busy),
    .job_valid(job_valid),
    .job_handle(job_handle),
    .job_next(job_next),
    .job_ack(job_ack),
    .read_request_valid(header_request_valid),
    .read_request_handle(header_request_handle),
    .read_request_accept(header_request_accept),
    .read_data_valid(read_data_valid && read_data_slot == HEADER_SLOT),
    .read_data(read_data),
    .link_request_valid(link_request_valid),
    .link_request_handle(link_request_handle),
    .link_request_accept(link_request_accept),
    .link_data_valid(link_data_valid),
    .link_data(link_data)
  );

  // Hold a refused frame for the free engine
  logic drop_valid_q;
  logic [1:0] drop_count_q;
  cell_t [FRAME_CELLS-1:0] drop_cells_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
    end else if (apply_drop) begin
      drop_valid_q <= 1'b1;
    end else if (drop_ready) begin
      drop_valid_q <= 1'b0;
    end
    if (apply_drop) begin
      drop_count_q <= s4_frame_q.cell_count;
      drop_cells_q <= s4_frame_q.cells;
    end
  end

  assign drop_valid = drop_valid_q;
  assign drop_count = drop_count_q;
  assign drop_cells = drop_cells_q;
  assign event_queue_full = apply_drop;

endmodule
